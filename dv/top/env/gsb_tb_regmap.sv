// ============================================================================
// gsb_tb_regmap.sv : C header addresses against the design's register map
// ============================================================================

// Register addresses of sw/gsb_regs.h, evaluated in C from the header itself
import "DPI-C" function int gsb_regmap_build(
  input int ports,
  input int rules,
  input int profiles,
  input int groups,
  input int hists,
  input int streams,
  input int lanes,
  input int rings
);
import "DPI-C" function int gsb_regmap_beyond_count();
import "DPI-C" function int gsb_regmap_address(
  input int list,
  input int index
);
import "DPI-C" function string gsb_regmap_name(
  input int list,
  input int index
);
import "DPI-C" function string gsb_regmap_macro(
  input int list,
  input int index
);

class gsb_regmap_test extends gsb_access_test;

  // --------------------------------------------------------------------------
  // Reduced sizes of the interface specification
  // --------------------------------------------------------------------------

  localparam int REDUCED_PORTS = 8;
  localparam int REDUCED_RULES = 16;
  localparam int REDUCED_PROFILES = 16;
  localparam int REDUCED_GROUPS = 16;
  localparam int REDUCED_HISTS = 4;
  localparam int REDUCED_STREAMS = 4;
  localparam int REDUCED_BANKS = 4;
  localparam int REDUCED_BUCKETS = 256;
  localparam int LIST_REGISTERS = 0;
  localparam int LIST_BEYOND = 1;
  localparam int PAGE_BYTES = 256;
  localparam int MAPPED_BLOCKS = 12;
  localparam int BLOCK_BYTES = 32'h1_0000;
  localparam logic [31:0] WRITE_PATTERN = 32'hFFFF_FFFF;

  typedef struct {
    logic [19:0] addr;
    string       name;
    logic [31:0] mask;
  } register_t;

  register_t   registers   [$];
  bit          mapped      [logic [19:0]];
  string       probes      [logic [19:0]];
  logic [31:0] first_read  [$];
  int          okay_reads;
  int          error_reads;
  int          error_writes;
  int          slverr_probes;
  int          decerr_probes;
  int          held_registers;
  int          second_reads;
  int          sweep_reads;
  int          sweep_okay;
  int          sweep_slverr;
  int          sweep_decerr;

  function new(gsb_env env);
    super.new(env);
  endfunction

  // --------------------------------------------------------------------------
  // Expected answers
  // --------------------------------------------------------------------------

  // First matching row of the response table in the control register section
  function automatic logic [1:0] expected_error(logic [19:0] addr);
    if (addr[19:16] >= 4'hC) return RESP_DECERR;
    if (addr[19:16] == 4'h2 && int'(addr[12:10]) >= REDUCED_PORTS) return RESP_DECERR;
    return RESP_SLVERR;
  endfunction

  // Bits that may change between the two passes without any write. The time
  // snapshot is retaken by every U_NS_LO read, CYCLES and BANK_OPS count
  // cycles and sweeps, IDLE follows the sweeper, replicas lock during the run
  // and the error probes set the status bits on purpose.
  function automatic logic [31:0] hold_mask(string macro);
    case (macro)
      "GSB_TIME_U_NS_LO", "GSB_TIME_U_NS_HI", "GSB_TIME_U_FRAC", "GSB_TIME_W_NS_LO",
      "GSB_TIME_W_NS_HI", "GSB_TIME_W_FRAC", "GSB_TIME_SNAP_EPOCH", "GSB_CORR_CYCLES_LO",
      "GSB_CORR_CYCLES_HI", "GSB_CORR_BANK_OPS_LO", "GSB_CORR_BANK_OPS_HI", "GSB_CTRL_IRQ_STATUS",
      "GSB_CTRL_ERROR_STATUS":
      return 32'h0;
      "GSB_CORR_STATUS": return GSB_CORR_STATUS_READY;
      "GSB_PORT_STATUS": return ~GSB_PORT_STATUS_LOCKED;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Address lists
  // --------------------------------------------------------------------------

  function automatic void probe(logic [31:0] addr, string reason);
    logic [19:0] word = addr[19:0] & ~20'h3;
    if (mapped.exists(word) || probes.exists(word)) return;
    probes[word] = reason;
  endfunction

  // Returns 0 when the header list cannot be built
  function automatic bit build_lists();
    int          count;
    logic [19:0] addr;
    bit          pages[logic [19:0]];
    logic [31:0] unshadowed[4] = '{GSB_BLK_CONTROL, GSB_BLK_TIME, GSB_BLK_PORT, GSB_BLK_DMA};
    registers.delete();
    mapped.delete();
    probes.delete();
    count = gsb_regmap_build(REDUCED_PORTS, REDUCED_RULES, REDUCED_PROFILES, REDUCED_GROUPS,
                             REDUCED_HISTS, REDUCED_STREAMS, REDUCED_PORTS, RINGS);
    if (count <= 0) begin
      env.fail($sformatf("header address list not built (%0d)", count));
      return 0;
    end

    // Every register of the header, each address once
    for (int i = 0; i < count; i++) begin
      int    value = gsb_regmap_address(LIST_REGISTERS, i);
      string name = gsb_regmap_name(LIST_REGISTERS, i);
      addr = 20'(value);
      if (value < 0 || value >= 32'h10_0000 || addr[1:0] != 2'b00)
        env.fail($sformatf("%s: header address 0x%0h is not an aligned 20-bit address", name,
                           value));
      else if (mapped.exists(addr)) env.fail($sformatf("%s: address 0x%05h given twice", name, addr));
      else begin
        mapped[addr] = 1;
        registers.push_back('{addr, name, hold_mask(gsb_regmap_macro(LIST_REGISTERS, i))});
        pages[addr & ~20'(PAGE_BYTES - 1)] = 1;
      end
    end

    // The element one past the end of each array in each dimension, unless
    // another register sits there
    for (int i = 0; i < gsb_regmap_beyond_count(); i++)
      probe(gsb_regmap_address(LIST_BEYOND, i),
            $sformatf("past %s", gsb_regmap_name(LIST_BEYOND, i)));

    // Every other word of each 256-byte page that holds a register
    foreach (pages[page])
      for (int offset = 0; offset < PAGE_BYTES; offset += 4)
        probe(32'(page) + 32'(offset), "gap in a register page");

    // Gaps that the specification names: the upper half of each block
    // without shadow registers, the end of every block and of every port's
    // 1 KiB, the far end of the bin range and the four unmapped blocks
    foreach (unshadowed[i]) probe(unshadowed[i] + GSB_SHADOW, "no shadow registers");
    for (int block = 0; block < 16; block++) begin
      string reason = (block >= 12) ? "unmapped block" : "block end";
      probe(32'(block) << 16, reason);
      probe((32'(block) << 16) + GSB_SHADOW, reason);
      probe((32'(block) << 16) + 32'hFFFC, reason);
    end
    for (int p = 0; p < REDUCED_PORTS; p++) probe(GSB_PORT_BASE(p) + 32'h3FC, "port end");
    probe(GSB_BLK_HIST_BIN2, "bins beyond the histograms");
    probe(GSB_BLK_HIST_BIN2 + 32'hFFFC, "bins beyond the histograms");
    return 1;
  endfunction

  // --------------------------------------------------------------------------
  // Passes
  // --------------------------------------------------------------------------

  function automatic bit is_bin(logic [19:0] addr);
    return addr >= 20'(GSB_BLK_HIST_BINS) && addr < 20'(GSB_BLK_PROBE_CHK);
  endfunction

  // Reads every header register, which must answer OKAY. The second pass
  // compares each value with the first, except the bits that move alone.
  // It leaves out the frozen bins, which are read-only and take two thirds
  // of the reads.
  task automatic read_registers(bit second);
    logic [ 1:0] resp = '0;
    logic [31:0] data = '0;
    foreach (registers[i]) begin
      if (second && is_bin(registers[i].addr)) continue;
      if (second) second_reads++;
      env.bus.read(registers[i].addr, data, resp);
      if (resp !== RESP_OKAY)
        env.fail($sformatf("%s at 0x%05h: read answered %0d, expected OKAY", registers[i].name,
                           registers[i].addr, resp));
      else okay_reads++;
      if (!second) first_read.push_back(data);
      else if (((data ^ first_read[i]) & registers[i].mask) != 0)
        env.fail($sformatf("%s at 0x%05h: read 0x%08h before the error probes, 0x%08h after",
                           registers[i].name, registers[i].addr, first_read[i], data));
      if (second && registers[i].mask != 32'hFFFF_FFFF) held_registers++;
    end
  endtask

  // ERROR_STATUS after the probes of one block, then cleared. A unit that
  // does not answer also gives SLVERR, so TIMEOUT must stay clear.
  task automatic check_error_status(int block);
    logic [31:0] status = '0;
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_ERROR_STATUS), status);
    if ((status & GSB_ERR_TIMEOUT) != 0)
      env.fail($sformatf("block 0x%0h: ERROR_STATUS 0x%08h has TIMEOUT set", block, status));
    if ((status & GSB_ERR_COMMIT_OVERRUN) != 0)
      env.fail($sformatf("block 0x%0h: ERROR_STATUS 0x%08h has COMMIT_OVERRUN set", block,
                         status));
    if (block >= 12 && (status & GSB_ERR_DECODE) == 0)
      env.fail($sformatf("block 0x%0h: ERROR_STATUS 0x%08h lacks DECODE", block, status));
    if (block < 12 && (status & GSB_ERR_DECODE) != 0)
      env.fail($sformatf("block 0x%0h: ERROR_STATUS 0x%08h has DECODE set", block, status));
    if (block > 0 && block < 12 && (status & GSB_ERR_UNIT_ERROR) == 0)
      env.fail($sformatf("block 0x%0h: ERROR_STATUS 0x%08h lacks UNIT_ERROR", block, status));
    env.bus.wr(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_ERROR_STATUS), 32'hFFFF_FFFF);
  endtask

  // Every probe word must answer the specified error to a read, with zero
  // data, and to a write, which changes nothing
  task automatic probe_gaps();
    logic [ 1:0] resp = '0;
    logic [ 1:0] expected;
    logic [31:0] data = '0;
    int          block = -1;
    foreach (probes[addr]) begin
      if (int'(addr[19:16]) != block) begin
        if (block >= 0) check_error_status(block);
        block = int'(addr[19:16]);
      end
      expected = expected_error(addr);
      if (expected == RESP_DECERR) decerr_probes++;
      else slverr_probes++;
      env.bus.read(addr, data, resp);
      if (resp !== expected || data !== 32'h0)
        env.fail($sformatf("0x%05h (%s): read answered %0d with 0x%08h, expected %0d and zero",
                           addr, probes[addr], resp, data, expected));
      else error_reads++;
      env.bus.write(addr, WRITE_PATTERN, resp);
      if (resp !== expected)
        env.fail($sformatf("0x%05h (%s): write answered %0d, expected %0d", addr, probes[addr],
                           resp, expected));
      else error_writes++;
    end
    if (block >= 0) check_error_status(block);
  endtask

  // Reads every aligned word of the mapped blocks once. A word answers OKAY
  // exactly where the header lists a register, and otherwise the error of the
  // response table with zero data, so a register that the design decodes
  // outside the header fails here wherever it lies.
  task automatic sweep_blocks(int first_block, int last_block);
    logic [ 1:0] resp = '0;
    logic [ 1:0] expected;
    logic [31:0] data = '0;
    logic [19:0] addr;
    int          expected_okay = 0;
    int          expected_slverr = 0;
    int          expected_decerr = 0;
    int          block_mismatches;

    env.bus.wr(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_ERROR_STATUS), 32'hFFFF_FFFF);
    for (int block = first_block; block <= last_block; block++) begin
      block_mismatches = 0;
      for (int offset = 0; offset < BLOCK_BYTES; offset += 4) begin
        addr = 20'((block * BLOCK_BYTES) + offset);
        expected = mapped.exists(addr) ? RESP_OKAY : expected_error(addr);
        case (expected)
          RESP_OKAY:   expected_okay++;
          RESP_DECERR: expected_decerr++;
          default:     expected_slverr++;
        endcase

        env.bus.read(addr, data, resp);
        sweep_reads++;
        case (resp)
          RESP_OKAY:   sweep_okay++;
          RESP_SLVERR: sweep_slverr++;
          RESP_DECERR: sweep_decerr++;
          default:     ;
        endcase
        if (resp !== expected || (expected != RESP_OKAY && data !== 32'h0)) begin
          block_mismatches++;
          env.fail($sformatf("sweep 0x%05h: read answered %0d with 0x%08h, expected %0d%s", addr,
                             resp, data, expected, (expected == RESP_OKAY) ? "" : " and zero"));
        end
      end
      if (block_mismatches != 0)
        $display("regmap: sweep of block 0x%0h, %0d of %0d words answered otherwise than the header gives",
                 block, block_mismatches, BLOCK_BYTES / 4);
      check_error_status(block);
    end

    $display("regmap: sweep of blocks 0x%0h to 0x%0h, %0d addresses read, %0d OKAY, %0d SLVERR, %0d DECERR",
             first_block, last_block, sweep_reads, sweep_okay, sweep_slverr, sweep_decerr);
    $display("regmap: header gives %0d OKAY, %0d SLVERR, %0d DECERR", expected_okay,
             expected_slverr, expected_decerr);
    if (sweep_reads != expected_okay + expected_slverr + expected_decerr)
      env.fail($sformatf("sweep read %0d addresses, expected %0d", sweep_reads,
                         expected_okay + expected_slverr + expected_decerr));
    if (expected_okay != 0 && sweep_okay == 0) env.fail("no sweep read answered OKAY");
    if (expected_slverr != 0 && sweep_slverr == 0) env.fail("no sweep read answered SLVERR");
    if (expected_decerr != 0 && sweep_decerr == 0) env.fail("no sweep read answered DECERR");
  endtask

  // --------------------------------------------------------------------------
  // Scenario
  // --------------------------------------------------------------------------

  // Bring-up at the reduced sizes, which the design must report, and the
  // header lists for them. Returns 0 when the lists cannot be built.
  task automatic prepare(output bit ready);
    logic [31:0] value = '0;

    // No traffic and no commit, so every register holds still except the
    // few named in hold_mask
    env.reset_all();
    env.wait_ready();

    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_CONFIG0), value);
    if (value != {8'(REDUCED_BANKS), 8'(REDUCED_HISTS), 8'(REDUCED_GROUPS), 8'(REDUCED_PORTS)})
      env.fail($sformatf("CONFIG0 0x%08h is not the reduced size", value));
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_CONFIG1), value);
    if (value != {16'(REDUCED_BUCKETS), 16'(REDUCED_RULES)})
      env.fail($sformatf("CONFIG1 0x%08h is not the reduced size", value));
    env.bus.rd(reg_addr(GSB_BLK_CLASSIFY, GSB_CLS_SIZES), value);
    if (value != {4'h0, 4'(REDUCED_PORTS), 8'(REDUCED_PROFILES), 16'(REDUCED_RULES)})
      env.fail($sformatf("classifier SIZES 0x%08h is not the reduced size", value));
    env.bus.rd(reg_addr(GSB_BLK_PROBE_CHK, GSB_PCHK_STATUS), value);
    if (int'(GSB_PCHK_STATUS_STREAMS(value)) != REDUCED_STREAMS)
      env.fail($sformatf("probe checker STATUS 0x%08h is not the reduced size", value));
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_ID), value);
    if (value != GSB_CTRL_ID_VALUE) env.fail($sformatf("ID reads 0x%08h", value));
    ready = build_lists();

    env.bus.wr(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_ERROR_STATUS), 32'hFFFF_FFFF);
    env.bus.wr(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_IRQ_STATUS), 32'hFFFF_FFFF);
  endtask

  task automatic scenario_regmap();
    logic [31:0] value = '0;
    bit          ready;
    realtime     start_time;

    prepare(ready);
    if (!ready) return;
    env.bus.timeout_cycles = longint'(ACCESS_TIMEOUT);
    start_time = $realtime;

    // Registers, then gaps, then registers again
    read_registers(1'b0);
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_ERROR_STATUS), value);
    if (value != 0) env.fail($sformatf("ERROR_STATUS 0x%08h after the register reads", value));
    probe_gaps();
    read_registers(1'b1);

    env.bus.timeout_cycles = 200000;
    $display("regmap: %0d header registers, %0d of %0d reads answered OKAY, %0d read again (%0d of them compared under a mask)",
             registers.size(), okay_reads, registers.size() + second_reads, second_reads,
             held_registers);
    $display("regmap: %0d gap words (%0d SLVERR, %0d DECERR), %0d reads and %0d writes answered as specified",
             probes.size(), slverr_probes, decerr_probes, error_reads, error_writes);
    $display("regmap: %0d core cycles of accesses", longint'(($realtime - start_time) / CORE_PERIOD));
    if (second_reads == 0 || okay_reads != registers.size() + second_reads ||
        error_reads != probes.size() ||
        error_writes != probes.size())
      env.fail("not every access was answered as specified");
  endtask

  // One slice of the sweep, blocks first_block to last_block. The whole
  // sweep does not fit in the CPU-time limit of one run, so the runs file
  // splits it.
  task automatic scenario_regmap_sweep();
    int      first_block = 0;
    int      last_block = MAPPED_BLOCKS - 1;
    bit      ready;
    realtime start_time;

    void'($value$plusargs("first_block=%d", first_block));
    void'($value$plusargs("last_block=%d", last_block));
    if (first_block < 0 || last_block >= MAPPED_BLOCKS || first_block > last_block) begin
      env.fail($sformatf("no mapped block in %0d to %0d", first_block, last_block));
      return;
    end

    prepare(ready);
    if (!ready) return;
    env.bus.timeout_cycles = longint'(ACCESS_TIMEOUT);
    start_time = $realtime;
    sweep_blocks(first_block, last_block);
    env.bus.timeout_cycles = 200000;
    $display("regmap: %0d core cycles of accesses", longint'(($realtime - start_time) / CORE_PERIOD));
  endtask

  task run(string name);
    case (name)
      "regmap":       scenario_regmap();
      "regmap_sweep": scenario_regmap_sweep();
      default:        super.run(name);
    endcase
  endtask
endclass
