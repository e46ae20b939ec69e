// ============================================================================
// gsb_cls_parse.sv : header parser and rule key builder
// ============================================================================

module gsb_cls_parse
  import gsb_pkg::*;
  import gsb_cls_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      in_valid,
    input cls_meta_t                 in_meta,
    input logic      [    WIN_W-1:0] in_data,
    input logic      [WIN_CNT_W-1:0] in_bytes,

    output logic                         out_valid,
    output cls_meta_t                    out_meta,
    output logic          [   WIN_W-1:0] out_data,
    output cls_rule_key_t                out_key,
    output logic          [OFFSET_W-1:0] out_payload
);

  localparam int unsigned TAG_SEL_W = 2;

  // Byte positions at which an IPv4 or IPv6 L4 header can start. Every L3
  // offset is 2 mod 4 and IP header lengths are multiples of 4, so the L4
  // header always starts at 4q + 2.
  localparam int unsigned L4_Q_MIN = (ETH_HDR_BYTES + 4 * IPV4_MIN_IHL) / 4;
  localparam int unsigned L4_Q_MAX = (ETH_HDR_BYTES + 2 * VLAN_TAG_BYTES + 4 * 15) / 4;

  function automatic logic [7:0] byte_at(logic [WIN_W-1:0] data, int unsigned index);
    return data[8*index+:8];
  endfunction

  function automatic logic is_tpid(logic [ETHERTYPE_W-1:0] value);
    return (value == ETH_VLAN_C) || (value == ETH_VLAN_S);
  endfunction

  // --------------------------------------------------------------------------
  // Stage A: byte mask, VLAN tags, probe header
  // --------------------------------------------------------------------------
  logic           [      WIN_W-1:0] masked_data;
  logic           [ETHERTYPE_W-1:0] type0;
  logic           [ETHERTYPE_W-1:0] type1;
  logic           [ETHERTYPE_W-1:0] type2;
  gsb_probe_hdr_t                   probe_hdr;
  logic           [            2:0] probe_flags;

  always_comb begin
    for (int i = 0; i < WIN_BYTES; i++) begin
      masked_data[8*i+:8] = (WIN_CNT_W'(i) < in_bytes) ? in_data[8*i+:8] : 8'h00;
    end
  end

  assign type0 = {byte_at(masked_data, ETH_TYPE_POS), byte_at(masked_data, ETH_TYPE_POS + 1)};
  assign type1 = {
    byte_at(masked_data, ETH_TYPE_POS + VLAN_TAG_BYTES),
    byte_at(masked_data, ETH_TYPE_POS + VLAN_TAG_BYTES + 1)
  };
  assign type2 = {
    byte_at(masked_data, ETH_TYPE_POS + 2 * VLAN_TAG_BYTES),
    byte_at(masked_data, ETH_TYPE_POS + 2 * VLAN_TAG_BYTES + 1)
  };

  always_comb begin
    probe_flags      = masked_data[8*PROBE_FLAGS_POS+:3];
    probe_hdr        = '0;
    probe_hdr.stream = masked_data[8*PROBE_STREAM_POS+:STREAM_W];
    for (int i = 0; i < SEQ_W / 8; i++) begin
      probe_hdr.seq[SEQ_W-1-8*i-:8] = byte_at(masked_data, PROBE_SEQ_POS + i);
    end
    for (int i = 0; i < (PROBE_TX_NS_W + TIME_FRAC_W) / 8; i++) begin
      probe_hdr.tx_ts.u[PROBE_TX_NS_W+TIME_FRAC_W-1-8*i-:8] =
          byte_at(masked_data, PROBE_TX_POS + i);
    end
    probe_hdr.tx_ts.epoch  = probe_flags[2:1];
    probe_hdr.tx_ts.locked = probe_flags[0];
  end

  logic                        a_valid_q;
  cls_meta_t                   a_meta_q;
  logic      [      WIN_W-1:0] a_data_q;
  logic      [  TAG_SEL_W-1:0] a_tags_q;
  logic      [ETHERTYPE_W-1:0] a_ethertype_q;
  logic      [  VLAN_ID_W-1:0] a_outer_vid_q;
  logic      [  VLAN_ID_W-1:0] a_inner_vid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      a_meta_q <= in_meta;
      a_meta_q.probe <= probe_hdr;
      a_data_q <= masked_data;
      a_outer_vid_q <= {
        masked_data[8*ETH_HDR_BYTES+:VLAN_ID_W-8], byte_at(masked_data, ETH_HDR_BYTES + 1)
      };
      a_inner_vid_q <= {
        masked_data[8*(ETH_HDR_BYTES+VLAN_TAG_BYTES)+:VLAN_ID_W-8],
        byte_at(masked_data, ETH_HDR_BYTES + VLAN_TAG_BYTES + 1)
      };
      if (!is_tpid(type0)) begin
        a_tags_q      <= 2'd0;
        a_ethertype_q <= type0;
      end else if (!is_tpid(type1)) begin
        a_tags_q      <= 2'd1;
        a_ethertype_q <= type1;
      end else begin
        a_tags_q      <= 2'd2;
        a_ethertype_q <= type2;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage B: IPv4 and IPv6 headers
  // --------------------------------------------------------------------------
  logic [IP_HDR_SPAN-1:0][7:0] ip_hdr;
  logic [   OFFSET_W-1:0]      l3_offset;
  logic                        is_ipv4;
  logic                        is_ipv6;
  logic [            3:0]      ihl;
  logic [           12:0]      fragment_offset;
  logic [  IP_ADDR_W-1:0]      v4_src;
  logic [  IP_ADDR_W-1:0]      v4_dst;
  logic [  IP_ADDR_W-1:0]      v6_src;
  logic [  IP_ADDR_W-1:0]      v6_dst;

  function automatic logic [IP_ADDR_W-1:0] hdr_word(logic [IP_HDR_SPAN-1:0][7:0] hdr,
                                                    int unsigned index);
    return {hdr[index], hdr[index+1], hdr[index+2], hdr[index+3]};
  endfunction

  assign l3_offset = OFFSET_W'(ETH_HDR_BYTES) + OFFSET_W'(VLAN_TAG_BYTES) * OFFSET_W'(a_tags_q);

  always_comb begin
    for (int j = 0; j < IP_HDR_SPAN; j++) begin
      unique case (a_tags_q)
        2'd1:    ip_hdr[j] = byte_at(a_data_q, ETH_HDR_BYTES + VLAN_TAG_BYTES + j);
        2'd2:    ip_hdr[j] = byte_at(a_data_q, ETH_HDR_BYTES + 2 * VLAN_TAG_BYTES + j);
        default: ip_hdr[j] = byte_at(a_data_q, ETH_HDR_BYTES + j);
      endcase
    end
  end

  assign ihl = ip_hdr[0][3:0];
  assign is_ipv4         = (a_ethertype_q == ETH_IPV4) && (ip_hdr[0][7:4] == 4'd4) &&
      (ihl >= 4'(IPV4_MIN_IHL));
  assign is_ipv6 = (a_ethertype_q == ETH_IPV6) && (ip_hdr[0][7:4] == 4'd6);
  assign fragment_offset = {ip_hdr[6][4:0], ip_hdr[7]};
  assign v4_src = hdr_word(ip_hdr, 12);
  assign v4_dst = hdr_word(ip_hdr, 16);

  // IPv6 addresses folded to 32 bits
  always_comb begin
    v6_src = '0;
    v6_dst = '0;
    for (int k = 0; k < 4; k++) begin
      v6_src ^= hdr_word(ip_hdr, 8 + 4 * k);
      v6_dst ^= hdr_word(ip_hdr, 24 + 4 * k);
    end
  end

  logic                         b_valid_q;
  cls_meta_t                    b_meta_q;
  logic          [   WIN_W-1:0] b_data_q;
  cls_rule_key_t                b_key_q;
  logic                         b_l4_header_q;
  logic          [OFFSET_W-1:0] b_l4_offset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid_q) begin
      b_meta_q              <= a_meta_q;
      b_data_q              <= a_data_q;
      b_key_q               <= '0;
      b_key_q.port          <= a_meta_q.port;
      b_key_q.outer_present <= (a_tags_q != 2'd0);
      b_key_q.outer_vid     <= (a_tags_q != 2'd0) ? a_outer_vid_q : '0;
      b_key_q.inner_present <= (a_tags_q == 2'd2);
      b_key_q.inner_vid     <= (a_tags_q == 2'd2) ? a_inner_vid_q : '0;
      b_key_q.ethertype     <= a_ethertype_q;
      if (is_ipv4) begin
        b_key_q.l3_type  <= L3_IPV4;
        b_key_q.protocol <= ip_hdr[9];
        b_key_q.src_addr <= v4_src;
        b_key_q.dst_addr <= v4_dst;
        b_l4_header_q    <= (fragment_offset == '0);
        b_l4_offset_q    <= l3_offset + {2'b00, ihl, 2'b00};
      end else if (is_ipv6) begin
        b_key_q.l3_type  <= L3_IPV6;
        b_key_q.protocol <= ip_hdr[6];
        b_key_q.src_addr <= v6_src;
        b_key_q.dst_addr <= v6_dst;
        b_l4_header_q    <= 1'b1;
        b_l4_offset_q    <= l3_offset + OFFSET_W'(IPV6_HDR_BYTES);
      end else begin
        b_l4_header_q <= 1'b0;
        b_l4_offset_q <= l3_offset;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage C: UDP and TCP headers, payload offset
  // --------------------------------------------------------------------------
  logic [3:0][7:0] l4_ports;
  logic [3:0]      tcp_doff_nibble;
  logic [3:0]      tcp_doff;
  logic            is_udp;
  logic            is_tcp;
  logic [5:0]      l4_q;

  assign l4_q = b_l4_offset_q[OFFSET_W-1:2];

  always_comb begin
    l4_ports        = '0;
    tcp_doff_nibble = '0;
    for (int q = L4_Q_MIN; q <= L4_Q_MAX; q++) begin
      if (l4_q == 6'(q)) begin
        for (int j = 0; j < 4; j++) begin
          l4_ports[3-j] = byte_at(b_data_q, 4 * q + 2 + j);
        end
        tcp_doff_nibble = b_data_q[8*(4*q+2+12)+4+:4];
      end
    end
  end

  assign tcp_doff = (tcp_doff_nibble < 4'(TCP_MIN_DOFF)) ? 4'(TCP_MIN_DOFF) : tcp_doff_nibble;
  assign is_udp   = b_l4_header_q && (b_key_q.protocol == IP_PROTO_UDP);
  assign is_tcp   = b_l4_header_q && (b_key_q.protocol == IP_PROTO_TCP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= b_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid_q) begin
      out_meta <= b_meta_q;
      out_data <= b_data_q;
      out_key  <= b_key_q;
      if (is_udp || is_tcp) begin
        out_key.l4_present <= 1'b1;
        out_key.src_port   <= {l4_ports[3], l4_ports[2]};
        out_key.dst_port   <= {l4_ports[1], l4_ports[0]};
      end
      if (is_udp) begin
        out_payload <= b_l4_offset_q + OFFSET_W'(UDP_HDR_BYTES);
      end else if (is_tcp) begin
        out_payload <= b_l4_offset_q + {2'b00, tcp_doff, 2'b00};
      end else begin
        out_payload <= b_l4_offset_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_window_bytes :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_bytes <= WIN_CNT_W'(WIN_BYTES));

  a_l4_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid_q && b_l4_header_q |-> b_l4_offset_q[1:0] == 2'd2);
`endif

endmodule
