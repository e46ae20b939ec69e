// ============================================================================
// tb_cls_model_pkg.sv : classifier reference model for the testbenches
// ============================================================================

package tb_cls_model_pkg;

  localparam int WINDOW = 128;
  localparam int MAX_RULES = 256;
  localparam int PROFILES = 16;

  typedef byte unsigned window_bytes_t[WINDOW];

  typedef struct {
    bit [159:0] value;
    bit [159:0] mask;
    bit         valid;
    int         role;
    int         group;
    int         profile;
  } rule_t;

  typedef struct {
    int        offset;
    int        size;
    bit [63:0] mask;
  } field_t;

  typedef struct {field_t field[4];} profile_t;

  typedef struct {
    bit [159:0] key;
    int         payload;
    int         l3_type;
    bit         l4_present;
  } parse_t;

  typedef struct {
    int        role;    // after demotion
    bit        hit;
    int        rule;
    int        group;
    bit        miss;
    bit        demote;
    bit [63:0] key;
  } result_t;

  localparam int ROLE_IGNORE = 0;
  localparam int ROLE_TICK = 1;
  localparam int ROLE_ORDER = 2;
  localparam int ROLE_PROBE = 3;

  // --------------------------------------------------------------------------
  // Parser, written from the register document
  // --------------------------------------------------------------------------
  function automatic int be16(const ref window_bytes_t b, input int i);
    return (int'(b[i]) << 8) | int'(b[i+1]);
  endfunction

  function automatic bit [31:0] be32(const ref window_bytes_t b, input int i);
    return {b[i], b[i+1], b[i+2], b[i+3]};
  endfunction

  function automatic parse_t parse(input window_bytes_t raw, input int nbytes, input int port);
    window_bytes_t b;
    parse_t        r;
    int t0, t1, ethertype, l3, l4, proto;
    bit outer, inner, l4_header;
    int outer_vid, inner_vid;
    bit [31:0] src, dst;
    int sport, dport, ihl, doff;

    for (int i = 0; i < WINDOW; i++) b[i] = (i < nbytes) ? raw[i] : 8'h00;
    outer = 0;
    inner = 0;
    outer_vid = 0;
    inner_vid = 0;
    t0 = be16(b, 12);
    if (t0 == 'h8100 || t0 == 'h88A8) begin
      outer = 1;
      outer_vid = be16(b, 14) & 'hFFF;
      t1 = be16(b, 16);
      if (t1 == 'h8100 || t1 == 'h88A8) begin
        inner = 1;
        inner_vid = be16(b, 18) & 'hFFF;
        ethertype = be16(b, 20);
        l3 = 22;
      end else begin
        ethertype = t1;
        l3 = 18;
      end
    end else begin
      ethertype = t0;
      l3 = 14;
    end

    r.l3_type = 0;
    proto = 0;
    src = 0;
    dst = 0;
    l4 = l3;
    l4_header = 0;
    ihl = b[l3] & 'hF;
    if (ethertype == 'h0800 && (b[l3] >> 4) == 4 && ihl >= 5) begin
      r.l3_type = 1;
      proto = b[l3+9];
      src = be32(b, l3 + 12);
      dst = be32(b, l3 + 16);
      l4 = l3 + 4 * ihl;
      l4_header = (((int'(b[l3+6]) & 'h1F) << 8) | int'(b[l3+7])) == 0;
    end else if (ethertype == 'h86DD && (b[l3] >> 4) == 6) begin
      r.l3_type = 2;
      proto = b[l3+6];
      src = be32(b, l3 + 8) ^ be32(b, l3 + 12) ^ be32(b, l3 + 16) ^ be32(b, l3 + 20);
      dst = be32(b, l3 + 24) ^ be32(b, l3 + 28) ^ be32(b, l3 + 32) ^ be32(b, l3 + 36);
      l4 = l3 + 40;
      l4_header = 1;
    end

    sport = 0;
    dport = 0;
    r.l4_present = 0;
    r.payload = l4;
    if (r.l3_type != 0 && l4_header && (proto == 17 || proto == 6)) begin
      r.l4_present = 1;
      sport = be16(b, l4);
      dport = be16(b, l4 + 2);
      if (proto == 17) begin
        r.payload = l4 + 8;
      end else begin
        doff = b[l4+12] >> 4;
        if (doff < 5) doff = 5;
        r.payload = l4 + 4 * doff;
      end
    end

    r.key          = '0;
    r.key[31:0]    = src;
    r.key[63:32]   = dst;
    r.key[79:64]   = 16'(sport);
    r.key[95:80]   = 16'(dport);
    r.key[111:96]  = 16'(ethertype);
    r.key[119:112] = 8'(proto);
    r.key[121:120] = 2'(r.l3_type);
    r.key[122]     = r.l4_present;
    r.key[130:128] = 3'(port);
    r.key[143:132] = 12'(outer_vid);
    r.key[144]     = outer;
    r.key[156:145] = 12'(inner_vid);
    r.key[157]     = inner;
    return r;
  endfunction

  // --------------------------------------------------------------------------
  // Key hash, bit by bit
  // --------------------------------------------------------------------------
  function automatic bit [63:0] rot(input bit [63:0] x, input int n);
    bit [63:0] y;
    for (int i = 0; i < 64; i++) y[i] = x[(i-n+64)%64];
    return y;
  endfunction

  function automatic bit [63:0] shr(input bit [63:0] x, input int n);
    bit [63:0] y;
    for (int i = 0; i < 64; i++) y[i] = (i + n < 64) ? x[i+n] : 1'b0;
    return y;
  endfunction

  function automatic bit [63:0] shl(input bit [63:0] x, input int n);
    bit [63:0] y;
    for (int i = 0; i < 64; i++) y[i] = (i - n >= 0) ? x[i-n] : 1'b0;
    return y;
  endfunction

  function automatic bit [63:0] hash(input bit [63:0] v0, input bit [63:0] v1, input bit [63:0] v2,
                                     input bit [63:0] v3);
    bit [63:0] x;
    x = v0 ^ rot(v1, 16) ^ rot(v2, 32) ^ rot(v3, 48);
    x = x ^ rot(x, 45) ^ rot(x, 24);
    x = x ^ shr(x, 22);
    x = x ^ shl(x, 19);
    x = x ^ rot(x, 29) ^ rot(x, 37);
    x = x ^ shr(x, 12);
    x = x ^ shl(x, 10);
    return x;
  endfunction

  // --------------------------------------------------------------------------
  // Classification
  // --------------------------------------------------------------------------
  function automatic result_t classify(
      input window_bytes_t raw, input int nbytes, input bit ended, input int length, input int port,
      input rule_t rules[MAX_RULES], input int num_rules, input profile_t profiles[PROFILES]);
    parse_t    p;
    result_t   r;
    window_bytes_t b;
    bit [63:0] v[4];
    int prof, size, start, stop;
    bit in_range;

    for (int i = 0; i < WINDOW; i++) b[i] = (i < nbytes) ? raw[i] : 8'h00;
    p = parse(raw, nbytes, port);
    r.hit = 0;
    r.rule = 0;
    r.group = 0;
    r.role = ROLE_IGNORE;
    prof = 0;
    for (int i = 0; i < num_rules; i++) begin
      if (rules[i].valid && (((p.key ^ rules[i].value) & rules[i].mask) == '0)) begin
        r.hit = 1;
        r.rule = i;
        r.group = rules[i].group;
        r.role = rules[i].role;
        prof = rules[i].profile;
        break;
      end
    end
    r.miss   = !r.hit;
    r.demote = 0;
    for (int f = 0; f < 4; f++) begin
      size = profiles[prof].field[f].size;
      if (size > 8) size = 8;
      v[f] = '0;
      if (size == 0) continue;
      start = p.payload + profiles[prof].field[f].offset;
      stop = start + size;
      in_range = (stop <= WINDOW) && (!ended || stop <= length - 4);
      if (!in_range) begin
        if (r.hit && (r.role == ROLE_TICK || r.role == ROLE_ORDER)) r.demote = 1;
        continue;
      end
      for (int i = 0; i < size; i++) v[f] = (v[f] << 8) | 64'(b[start+i]);
      v[f] &= profiles[prof].field[f].mask;
    end
    r.key = hash(v[0], v[1], v[2], v[3]);
    if (r.demote) r.role = ROLE_IGNORE;
    return r;
  endfunction

  // --------------------------------------------------------------------------
  // Frame builder
  // --------------------------------------------------------------------------
  typedef struct {
    int        tags;       // 0, 1 or 2
    bit [15:0] tpid[2];
    int        vid[2];
    int        l3;         // 0 other, 4 IPv4, 6 IPv6, 5 IPv4 with a bad version or IHL
    bit [15:0] ethertype;  // used when l3 is 0
    int        ihl;
    bit        fragment;
    int        proto;
    int        doff;
    bit [31:0] addr[8];    // IPv4 uses [0] and [4], IPv6 all
    int        sport;
    int        dport;
    int        length;     // frame length with FCS
  } frame_spec_t;

  function automatic void put16(ref window_bytes_t b, input int i, input int v);
    if (i < WINDOW) b[i] = 8'(v >> 8);
    if (i + 1 < WINDOW) b[i+1] = 8'(v);
  endfunction

  function automatic void put32(ref window_bytes_t b, input int i, input bit [31:0] v);
    put16(b, i, int'(v[31:16]));
    put16(b, i + 2, int'(v[15:0]));
  endfunction

  // Random payload first, then the headers over it
  function automatic void build(input frame_spec_t s, ref window_bytes_t b);
    int pos, l4;
    for (int i = 0; i < WINDOW; i++) b[i] = 8'($urandom);
    pos = 12;
    for (int t = 0; t < s.tags; t++) begin
      put16(b, pos, int'(s.tpid[t]));
      put16(b, pos + 2, (int'($urandom) & 'hF000) | s.vid[t]);
      pos += 4;
    end
    case (s.l3)
      4, 5: begin
        put16(b, pos, 'h0800);
        pos += 2;
        b[pos] = 8'((s.l3 == 4 ? 8'h40 : (($urandom & 1) ? 8'h60 : 8'h40)) | 8'(s.ihl));
        put16(b, pos + 6, s.fragment ? (1 + ($urandom % 'h1FFF)) : ($urandom & 'hE000));
        b[pos+9] = 8'(s.proto);
        put32(b, pos + 12, s.addr[0]);
        put32(b, pos + 16, s.addr[4]);
        l4 = pos + 4 * s.ihl;
      end
      6: begin
        put16(b, pos, 'h86DD);
        pos += 2;
        b[pos]   = 8'h60 | (b[pos] & 8'h0F);
        b[pos+6] = 8'(s.proto);
        for (int k = 0; k < 8; k++) put32(b, pos + 8 + 4 * k, s.addr[k]);
        l4 = pos + 40;
      end
      default: begin
        put16(b, pos, int'(s.ethertype));
        l4 = WINDOW;
      end
    endcase
    if (l4 < WINDOW - 13) begin
      put16(b, l4, s.sport);
      put16(b, l4 + 2, s.dport);
      b[l4+12] = 8'((s.doff << 4) | (b[l4+12] & 8'h0F));
    end
  endfunction

  function automatic frame_spec_t random_spec();
    frame_spec_t s;
    int          pick;
    s.tags = $urandom % 3;
    for (int t = 0; t < 2; t++) begin
      s.tpid[t] = ($urandom & 1) ? 16'h8100 : 16'h88A8;
      s.vid[t]  = ($urandom & 1) ? ($urandom % 4) : ($urandom & 'hFFF);
    end
    pick = $urandom % 16;
    s.l3 = (pick < 7) ? 4 : (pick < 12) ? 6 : (pick < 13) ? 5 : 0;
    s.ethertype = ($urandom & 1) ? 16'h88B5 : 16'($urandom);
    s.ihl = (s.l3 == 5 && ($urandom & 1)) ? ($urandom % 5) : 5 + (($urandom & 1) ? 0 : $urandom % 11);
    s.fragment = ($urandom % 8) == 0;
    pick = $urandom % 8;
    s.proto = (pick < 3) ? 17 : (pick < 6) ? 6 : ($urandom % 256);
    s.doff = ($urandom % 4 == 0) ? ($urandom % 16) : 5 + ($urandom % 3);
    for (int k = 0; k < 8; k++) s.addr[k] = ($urandom & 1) ? 32'($urandom % 4) : 32'($urandom);
    s.sport = ($urandom & 1) ? ($urandom % 4) : ($urandom & 'hFFFF);
    s.dport = ($urandom & 1) ? ($urandom % 4) : ($urandom & 'hFFFF);
    pick = $urandom % 4;
    s.length = (pick == 0) ? 64 + ($urandom % 8) : (pick == 1) ? 64 + ($urandom % 80) :
        64 + ($urandom % 400);
    return s;
  endfunction

endpackage
