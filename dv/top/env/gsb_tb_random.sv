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
// Weighted bag
// ----------------------------------------------------------------------------

// A weighted field is drawn in post_randomize from a bag that holds each kind
// as often as its weight and is refilled when empty, rather than with dist.
// A run of a few hundred draws then takes every kind close to its weight, and
// a kind that is never drawn points at a fault in the draw.
class gsb_bag;
  string name;
  string labels [$];
  int    weights[$];
  int    left   [$];
  int    drawn  [$];

  function new(string name);
    this.name = name;
  endfunction

  function void add(string label, int weight);
    labels.push_back(label);
    weights.push_back(weight);
    left.push_back(0);
    drawn.push_back(0);
  endfunction

  // Kind at a roll among the kinds left, taken out of the bag
  function int draw(bit [31:0] roll);
    int total = 0;
    int at = 0;
    foreach (left[k]) total += left[k];
    if (total == 0)
      foreach (left[k]) begin
        left[k] = weights[k];
        total += left[k];
      end
    at = int'(roll % 32'(total));
    foreach (left[k]) begin
      if (at < left[k]) begin
        left[k]--;
        drawn[k]++;
        return k;
      end
      at -= left[k];
    end
    return 0;
  endfunction

  function string counts();
    string line = name;
    foreach (drawn[k]) begin
      line = {line, $sformatf(" %s %0d (weight %0d)", labels[k], drawn[k], weights[k])};
    end
    return line;
  endfunction

  // Kinds with a weight that were never drawn
  function string missing();
    string line = "";
    foreach (drawn[k]) if (weights[k] != 0 && drawn[k] == 0) line = {line, " ", labels[k]};
    return line;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Frame item
// ----------------------------------------------------------------------------

class gsb_frame_item;
  // Set by the scenario before randomize()
  int              want_role;
  int              want_group;
  int              want_port;
  int              number;

  rand int         role;
  rand int         group;
  rand int         port;
  rand bit  [31:0] length_roll;
  rand int         length_short;
  rand int         length_mid;
  rand int         length_long;
  rand bit  [31:0] vlan_roll;
  rand bit  [ 1:0] vlan_ad;
  rand bit  [11:0] vlan_id          [2];
  rand bit  [31:0] l3_roll;
  rand bit         tcp;
  rand int         ip_option_words;
  rand int         tcp_option_words;
  rand bit  [31:0] gap_roll;
  rand int         gap_long;
  rand int         start_lane;
  rand bit  [31:0] err_roll;
  rand bit  [31:0] error_roll;
  rand int         other_port;

  // Drawn in post_randomize
  int              length;
  int              vlan_depth;
  l3_kind_e        l3;
  int              gap;
  err_e            err;
  int              error_at;

  gsb_bag          length_bag;
  gsb_bag          vlan_bag;
  gsb_bag          l3_bag;
  gsb_bag          gap_bag;
  gsb_bag          err_bag;

  constraint c_fixed {
    role == want_role;
    group == want_group;
    port == want_port;
  }

  constraint c_length {
    length_short inside {[64 : 127]};
    length_mid inside {[128 : 1518]};
    length_long inside {[1519 : 9216]};
  }

  constraint c_l3 {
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
    gap_long inside {[13 : 64]};
    start_lane inside {[0 : 7]};
  }

  function new();
    length_bag = new("frame lengths");
    length_bag.add("64-127", 55);
    length_bag.add("128-1518", 40);
    length_bag.add("1519-9216", 5);
    vlan_bag = new("VLAN tags");
    vlan_bag.add("0", 6);
    vlan_bag.add("1", 3);
    vlan_bag.add("2", 1);
    l3_bag = new("L3 headers");
    l3_bag.add("IPv4", 5);
    l3_bag.add("IPv4-options", 2);
    l3_bag.add("IPv6", 3);
    gap_bag = new("gaps");
    gap_bag.add("12", 8);
    gap_bag.add("13-64", 2);
    err_bag = new("frame errors");
    err_bag.add("none", 88);
    err_bag.add("FCS", 4);
    err_bag.add("preamble", 3);
    err_bag.add("code", 3);
    err_bag.add("truncated", 2);
  endfunction

  function void post_randomize();
    case (length_bag.draw(
        length_roll
    ))
      0:       length = length_short;
      1:       length = length_mid;
      default: length = length_long;
    endcase
    vlan_depth = vlan_bag.draw(vlan_roll);
    l3 = l3_kind_e'(l3_bag.draw(l3_roll));
    gap = (gap_bag.draw(gap_roll) == 0) ? 12 : gap_long;
    case (err_bag.draw(
        err_roll
    ))
      0:       err = ERR_NONE;
      1:       err = ERR_FCS;
      2:       err = ERR_PREAMBLE;
      3:       err = ERR_CODE;
      default: err = ERR_TRUNC;
    endcase
    error_at = 20 + int'(error_roll % 32'(length - 20));
  endfunction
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
  rand bit   [31:0] mask_roll   [4];
  rand int          hist;
  rand bit          linear;
  rand int          shift;
  rand int          hist_offset;

  // Set by the settings item
  bit               full_mask   [4];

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
  }
endclass

// One bag of field masks serves every group, so a run draws both kinds
class gsb_config_item;
  gsb_group_item groups        [RANDOM_GROUPS];
  gsb_bag        mask_bag;
  rand bit       overlap_vlan;
  rand bit       overlap_v6;
  rand int       overlap_group;

  constraint c_overlap {overlap_group inside {[1 : RANDOM_GROUPS]};}

  function new();
    foreach (groups[g]) groups[g] = new();
    mask_bag = new("field masks");
    mask_bag.add("full", 3);
    mask_bag.add("partial", 1);
  endfunction

  function void post_randomize();
    foreach (groups[g]) begin
      if (groups[g].randomize() == 0) $error("group item did not randomize");
      foreach (groups[g].mask[i]) begin
        groups[g].full_mask[i] = (mask_bag.draw(groups[g].mask_roll[i]) == 0);
        if (groups[g].full_mask[i]) groups[g].mask[i] = '1;
        else groups[g].mask[i] = groups[g].mask[i] | 64'h1;
      end
    end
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
