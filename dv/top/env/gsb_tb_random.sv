// ============================================================================
// gsb_tb_random.sv : constrained-random frame, settings and scenario items
// ============================================================================

typedef enum int {
  L3_IPV4,
  L3_IPV4_OPTIONS,
  L3_IPV6
} l3_kind_e;

localparam int RANDOM_GROUPS = 3;
localparam int TICK_PORT_BASE = 31000;
localparam int ORDER_PORT_BASE = 9100;

// ----------------------------------------------------------------------------
// Frame item
// ----------------------------------------------------------------------------

class gsb_frame_item;
  // Set by the scenario before randomize()
  int                   want_role;
  int                   want_group;
  int                   want_port;
  int                   number;

  rand int              role;
  rand int              group;
  rand int              port;
  rand int              length;
  rand int              vlan_depth;
  rand bit       [ 1:0] vlan_ad;
  rand bit       [11:0] vlan_id          [2];
  rand l3_kind_e        l3;
  rand bit              tcp;
  rand int              ip_option_words;
  rand int              tcp_option_words;
  rand int              gap;
  rand int              start_lane;
  rand err_e            err;
  rand int              error_at;
  rand int              other_port;

  constraint c_fixed {
    role == want_role;
    group == want_group;
    port == want_port;
  }

  constraint c_length {
    length dist {
      [  64 :  127] :/ 55,
      [ 128 : 1518] :/ 40,
      [1519 : 9216] :/ 5
    };
  }

  constraint c_vlan {
    vlan_depth dist {
      0 := 6,
      1 := 3,
      2 := 1
    };
  }

  constraint c_l3 {
    l3 dist {
      L3_IPV4         := 5,
      L3_IPV4_OPTIONS := 2,
      L3_IPV6         := 3
    };
    ip_option_words inside {[1 : 3]};
    tcp_option_words inside {[0 : 3]};
  }

  // Ticks come on UDP and orders on TCP, which is what the rules match
  constraint c_l4 {
    (role == int'(ROLE_TICK)) -> (tcp == 1'b0);
    (role == int'(ROLE_ORDER)) -> (tcp == 1'b1);
    other_port inside {[5000 : 5999]};
  }

  constraint c_gap {
    gap dist {
      12        := 8,
      [13 : 64] := 2
    };
    start_lane inside {[0 : 7]};
  }

  constraint c_err {
    err dist {
      ERR_NONE     := 88,
      ERR_FCS      := 4,
      ERR_PREAMBLE := 3,
      ERR_CODE     := 3,
      ERR_TRUNC    := 2
    };
    error_at inside {[20 : 9215]};
    error_at < length;
  }
endclass

// ----------------------------------------------------------------------------
// Frame builder
// ----------------------------------------------------------------------------

// Payload bytes depend only on the message number and the byte index, so a
// tick and an order with one number give one key under any shared profile
function automatic byte unsigned payload_byte(int number, int index);
  logic [31:0] x = 32'(number) * 32'h9E37_79B1 ^ 32'(index) * 32'h85EB_CA6B;
  x = x ^ (x >> 15);
  return x[7:0];
endfunction

function automatic void put16(ref bytes_t data, input int at, input int value);
  data[at]   = 8'(value >> 8);
  data[at+1] = 8'(value);
endfunction

function automatic gsb_frame build_frame(gsb_frame_item item);
  gsb_frame f = new();
  bytes_t   d;
  int       at = 12;
  int       l3 = 0;
  int       l4 = 0;
  int       payload = 0;
  int       header = 0;
  int       length = item.length;
  int       dport = 0;

  // Header size decides the smallest frame
  header = 14 + 4 * item.vlan_depth;
  header += (item.l3 == L3_IPV6) ? 40 : (item.l3 == L3_IPV4_OPTIONS) ? 20 + 4 * item.ip_option_words : 20;
  header += item.tcp ? 20 + 4 * item.tcp_option_words : 8;
  if (length < header + 4) length = header + 4;
  if (length < 64) length = 64;
  d = new[length];
  foreach (d[i]) d[i] = 8'h00;

  // Ethernet and tags
  for (int i = 0; i < 6; i++) begin
    d[i]   = 8'h02 + 8'(i);
    d[6+i] = 8'h10 + 8'(item.port);
  end
  for (int t = 0; t < item.vlan_depth; t++) begin
    put16(d, at, item.vlan_ad[t] ? 'h88A8 : 'h8100);
    put16(d, at + 2, int'(item.vlan_id[t]));
    at += 4;
  end
  put16(d, at, (item.l3 == L3_IPV6) ? 'h86DD : 'h0800);
  l3 = at + 2;

  // IP header
  if (item.l3 == L3_IPV6) begin
    d[l3] = 8'h60;
    put16(d, l3 + 4, length - 4 - l3 - 40);
    d[l3+6] = item.tcp ? 8'd6 : 8'd17;
    d[l3+7] = 8'd64;
    for (int i = 0; i < 32; i++) d[l3+8+i] = 8'(8'h20 + i + 3 * item.port);
    l4 = l3 + 40;
  end else begin
    int ihl = (item.l3 == L3_IPV4_OPTIONS) ? 5 + item.ip_option_words : 5;
    d[l3] = 8'(8'h40 | ihl);
    put16(d, l3 + 2, length - 4 - l3);
    put16(d, l3 + 6, 'h4000);
    d[l3+8] = 8'd64;
    d[l3+9] = item.tcp ? 8'd6 : 8'd17;
    for (int i = 0; i < 8; i++) d[l3+12+i] = 8'(8'h0A + i + item.port);
    for (int i = 20; i < 4 * ihl; i++) d[l3+i] = 8'h01;
    l4 = l3 + 4 * ihl;
  end

  // L4 header
  if (item.role == int'(ROLE_TICK)) dport = TICK_PORT_BASE + item.group;
  else if (item.role == int'(ROLE_ORDER)) dport = ORDER_PORT_BASE + item.group;
  else dport = item.other_port;
  put16(d, l4, 40000 + item.port);
  put16(d, l4 + 2, dport);
  if (item.tcp) begin
    d[l4+12] = 8'((5 + item.tcp_option_words) << 4);
    d[l4+13] = 8'h18;
    for (int i = 20; i < 20 + 4 * item.tcp_option_words; i++) d[l4+i] = 8'h01;
    payload = l4 + 20 + 4 * item.tcp_option_words;
  end else begin
    put16(d, l4 + 4, length - 4 - l4);
    payload = l4 + 8;
  end
  for (int i = payload; i < length - 4; i++) d[i] = payload_byte(item.number, i - payload);
  set_fcs(d);

  // Errors
  f.err = item.err;
  f.error_at = item.error_at;
  case (item.err)
    ERR_FCS:  d[length-1] = d[length-1] ^ 8'h5A;
    ERR_TRUNC: begin
      bytes_t cut = new[(length > 80) ? length - 13 : length - 3];
      foreach (cut[i]) cut[i] = d[i];
      d = cut;
    end
    ERR_CODE: if (f.error_at >= d.size()) f.error_at = d.size() - 1;
    default:  ;
  endcase

  f.data = d;
  f.length = d.size();
  f.number = item.number;
  f.gap = item.gap;
  f.template_name = "random";
  return f;
endfunction

// ----------------------------------------------------------------------------
// Settings item
// ----------------------------------------------------------------------------

class gsb_group_item;
  rand bit          all_match;
  rand int          age;
  rand int          fields;
  rand int          offset      [4];
  rand int          size        [4];
  rand logic [63:0] mask        [4];
  rand bit          full_mask   [4];
  rand int          hist;
  rand bit          linear;
  rand int          shift;
  rand int          hist_offset;

  constraint c_policy {
    age inside {[80 : 400]};
    fields inside {[1 : 4]};
    hist inside {[0 : 3]};
    shift inside {[0 : 8]};
    hist_offset inside {[-2000 : 4000]};
  }

  // Fields stay inside the first 24 payload bytes, so most frames keep them
  // in the window and short ones are demoted
  constraint c_fields {
    foreach (offset[i]) offset[i] inside {[0 : 16]};
    foreach (size[i]) size[i] inside {[1 : 8]};
    foreach (full_mask[i])
    full_mask[i] dist {
      1 := 3,
      0 := 1
    };
  }

  function void post_randomize();
    foreach (mask[i]) begin
      if (full_mask[i]) mask[i] = '1;
      else mask[i] = mask[i] | 64'h1;
    end
  endfunction
endclass

class gsb_config_item;
  gsb_group_item groups        [RANDOM_GROUPS];
  rand bit       overlap_vlan;
  rand bit       overlap_v6;
  rand int       overlap_group;

  constraint c_overlap {overlap_group inside {[1 : RANDOM_GROUPS]};}

  function new();
    foreach (groups[g]) groups[g] = new();
  endfunction

  function void post_randomize();
    foreach (groups[g]) if (groups[g].randomize() == 0) $error("group item did not randomize");
  endfunction
endclass

// ----------------------------------------------------------------------------
// Scenario item
// ----------------------------------------------------------------------------

class gsb_scenario_item;
  rand int ticks;
  rand int load_pct        [8];
  rand int order_delay_min;
  rand int order_delay_max;
  rand int no_tick_pct;
  rand int orders_max;
  rand bit duplicate_feeds;
  rand int duplicate_skew;
  rand int other_pct;
  rand int commit_at_pct;
  rand int swap_at_pct;

  constraint c_load {
    ticks inside {[80 : 160]};
    foreach (load_pct[p]) load_pct[p] inside {[10 : 90]};
    order_delay_min inside {[0 : 400]};
    order_delay_max inside {[600 : 4000]};
    no_tick_pct inside {[0 : 25]};
    orders_max inside {[1 : 3]};
    duplicate_skew inside {[0 : 400]};
    other_pct inside {[0 : 15]};
    commit_at_pct inside {[20 : 80]};
    swap_at_pct inside {[10 : 90]};
  }
endclass
