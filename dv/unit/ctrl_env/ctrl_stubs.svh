// ============================================================================
// ctrl_stubs.svh : register stubs for units not instantiated
// ============================================================================

  // Stub units answer with an error at this offset
  localparam logic [11:0] STUB_ERROR_OFFSET = 12'hFFC;

  int                  stub_delay           [REGP_COUNT] = '{default: 0};
  int                  stub_count           [REGP_COUNT];
  logic         [19:0] stub_addr            [REGP_COUNT];
  logic                stub_write           [REGP_COUNT];
  logic         [31:0] stub_memory          [REGP_COUNT]                 [logic [19:0]];
  gsb_reg_rsp_t        stub_rsp             [REGP_COUNT];

  // Shadow writes that reached a unit while stub_hold was set
  bit                  stub_hold;
  int                  stub_held_writes = 0;

  function automatic logic [31:0] stub_default(int port, logic [19:0] address);
    return {12'h5A0 + 12'(port), address};
  endfunction

  function automatic gsb_reg_rsp_t stub_answer(int port, gsb_reg_req_t request);
    gsb_reg_rsp_t response;
    response       = '0;
    response.ready = 1'b1;
    response.error = (request.addr[11:0] == STUB_ERROR_OFFSET);
    if (request.write) begin
      stub_memory[port][request.addr] = request.wdata;
    end else if (stub_memory[port].exists(request.addr)) begin
      response.rdata = stub_memory[port][request.addr];
    end else begin
      response.rdata = stub_default(port, request.addr);
    end
    return response;
  endfunction

  for (genvar p = 0; p < REGP_COUNT; p++) begin : g_stub
    if (!STUB_SKIP[p]) begin : g_answer
      logic busy = 1'b0;
      int   wait_left = 0;

      initial begin
        stub_rsp[p]   = '0;
        stub_count[p] = 0;
      end

      always @(negedge clk) begin
        stub_rsp[p] <= '0;
        if (!rst_n) begin
          busy <= 1'b0;
        end else if (!busy && reg_req[p].valid) begin
          busy <= 1'b1;
          stub_count[p]++;
          stub_addr[p]  = reg_req[p].addr;
          stub_write[p] = reg_req[p].write;
          if (reg_req[p].write && reg_req[p].addr[SHADOW_BIT] && stub_hold) stub_held_writes++;
          if (stub_delay[p] == STUB_AT_ONCE) begin
            wait_left   <= -2;
            stub_rsp[p] <= stub_answer(p, reg_req[p]);
          end else if (stub_delay[p] == STUB_RANDOM) begin
            wait_left <= $urandom_range(3, 0);
          end else begin
            wait_left <= stub_delay[p];
          end
        end else if (busy && !reg_req[p].valid) begin
          busy <= 1'b0;
        end else if (busy && wait_left == 0) begin
          wait_left   <= -2;
          stub_rsp[p] <= stub_answer(p, reg_req[p]);
        end else if (busy && wait_left > 0) begin
          wait_left <= wait_left - 1;
        end
      end

      assign reg_rsp[p] = stub_rsp[p];
    end
  end
