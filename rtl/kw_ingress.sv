// Frame ingress

module kw_ingress
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter type gcfg_t = logic,
    parameter type beat_t = logic,
    parameter type beat_end_t = logic,
    parameter type frame_t = logic,
    parameter type cnt_ingress_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Frames from the MAC
    input  logic                      s_axis_tvalid,
    output logic                      s_axis_tready,
    input  logic [     DataWidth-1:0] s_axis_tdata,
    input  logic [     BeatBytes-1:0] s_axis_tkeep,
    input  logic                      s_axis_tlast,
    input  logic [TimestampWidth-1:0] s_axis_tuser,

    // Global configuration, live and sampled at frame start
    input  gcfg_t gcfg_i,
    output gcfg_t gcfg_o,

    output beat_t        beat_o,
    output beat_end_t    beat_end_o,
    output frame_t       frame_o,
    output cnt_ingress_t count_o
);

  `include "kw_widths.svh"

  localparam int unsigned PositionWidth = $clog2(BeatBytes);
  localparam int unsigned CountWidth = PositionWidth + 1;
  localparam int unsigned BeatIndexWidth = 3;
  localparam int unsigned FrameOffsetWidth = BeatIndexWidth + PositionWidth;
  localparam int unsigned PayloadEndWidth = 18;
  localparam int unsigned ChecksumWidth = 17;
  localparam int unsigned WordSumWidth = 20;
  localparam int unsigned BeatWords = BeatBytes / 2;
  localparam int unsigned BeatGroups = BeatBytes / 4;
  localparam int unsigned GroupWidth = 32;
  localparam int unsigned NarrowWidth = CountWidth + 2;
  localparam int unsigned AddressWidth = 32;
  localparam int unsigned PortWidth = 16;
  localparam int unsigned MaxBeatIndex = (1 << BeatIndexWidth) - 1;

  // Header constants
  localparam logic [15:0] EtherTypeIpv4 = 16'h0800;
  localparam logic [15:0] EtherTypeVlan = 16'h8100;
  localparam logic [3:0] IpVersion = 4'd4;
  localparam logic [3:0] MinimumIhl = 4'd5;
  localparam logic [15:0] FragmentMask = 16'h3FFF;
  localparam logic [7:0] ProtocolUdp = 8'd17;
  localparam logic [15:0] MinimumUdpLength = 16'd8;
  localparam logic [ChecksumWidth-1:0] ChecksumGood = ChecksumWidth'(16'hFFFF);
  localparam logic [FrameOffsetWidth-1:0] IpStart = FrameOffsetWidth'(14);
  localparam logic [FrameOffsetWidth-1:0] IpStartVlan = FrameOffsetWidth'(18);
  localparam logic [FrameOffsetWidth-1:0] PortOffsetUntagged = FrameOffsetWidth'(16);
  localparam logic [FrameOffsetWidth-1:0] PortOffsetVlan = FrameOffsetWidth'(20);
  localparam logic [FrameOffsetWidth-1:0] PortToPayload = FrameOffsetWidth'(6);
  localparam logic [FrameOffsetWidth-1:0] PortToHeaderEnd = FrameOffsetWidth'(2);

  function automatic logic [7:0] byte_at(input logic [DataWidth-1:0] data,
                                         input int unsigned position);
    return data[8*position+:8];
  endfunction

  // Capture flops, with nothing in front of them
  logic                      ready_q;
  logic                      ready_seen_q;
  logic                      tvalid_q;
  logic [     DataWidth-1:0] data_q;
  logic [     BeatBytes-1:0] keep_q;
  logic                      last_q;
  logic [TimestampWidth-1:0] user_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= 1'b0;
      ready_seen_q <= 1'b0;
      tvalid_q     <= 1'b0;
    end else begin
      ready_q      <= 1'b1;
      ready_seen_q <= ready_q;
      tvalid_q     <= s_axis_tvalid;
    end
  end

  always_ff @(posedge clk) begin
    data_q <= s_axis_tdata;
    keep_q <= s_axis_tkeep;
    last_q <= s_axis_tlast;
    user_q <= s_axis_tuser;
  end

  assign s_axis_tready = ready_q;

  logic valid;
  assign valid = tvalid_q && ready_seen_q;

  // Global configuration sample
  gcfg_t config_sample_q;
  gcfg_t frame_config_q;

  always_ff @(posedge clk) begin
    config_sample_q <= gcfg_i;
  end

  // Frame position
  logic                      first_q;
  logic [BeatIndexWidth-1:0] index_q;
  logic                      first;
  logic [BeatIndexWidth-1:0] index;

  assign first = first_q;
  assign index = first_q ? '0 : index_q;

  // Parse state, valid within the current frame
  logic                        vlan_q;
  logic                        header_ok_q;
  logic                        ihl_known_q;
  logic [FrameOffsetWidth-1:0] port_offset_q;
  logic [   ChecksumWidth-1:0] checksum_q;
  logic [                15:0] address_high_q;
  logic [     CFG.filters-1:0] group_match_q;
  logic                        filter_pass_q;
  logic [FilterIndexWidth-1:0] channel_q;
  logic                        length_known_q;
  logic [ PayloadEndWidth-1:0] payload_end_q;
  logic                        live_q;
  logic [        TagWidth-1:0] tag_q;

  // Parse results decided a beat ahead, so that beat_o leaves registers
  logic                            start_q;
  logic        [PositionWidth-1:0] start_position_q;
  logic                            udp_here_q;
  logic        [   BeatGroups-1:0] udp_group_q;
  logic signed [  NarrowWidth-1:0] end_bias_q;
  logic                            payload_ends_q;
  logic        [   CountWidth-1:0] end_count_q;
  logic                            checksum_ok;

  // Count the kept bytes from the top of the run, which is shorter than adding them
  logic [       BeatBytes-1:0] keep_top;
  logic [      CountWidth-1:0] keep_ones;
  logic [      CountWidth-1:0] keep_count;

  assign keep_top = keep_q & ~(keep_q >> 1);

  always_comb begin
    keep_ones = '0;
    for (int i = 0; i < BeatBytes; i++) begin
      keep_ones = keep_ones | (keep_top[i] ? CountWidth'(i + 1) : '0);
    end
  end

  assign keep_count = last_q ? keep_ones : CountWidth'(BeatBytes);

  // Ethernet header and tag
  logic [                15:0] ether_type;
  logic                        vlan;
  logic [FrameOffsetWidth-1:0] ip_start;

  assign ether_type = {byte_at(data_q, 12), byte_at(data_q, 13)};
  assign vlan = first ? (ether_type == EtherTypeVlan) : vlan_q;
  assign ip_start = vlan ? IpStartVlan : IpStart;

  // Version and header length
  logic                        ihl_here;
  logic [                 7:0] version_byte;
  logic [FrameOffsetWidth-1:0] port_offset;

  assign ihl_here = (first && !vlan) || (index == 1 && vlan_q);
  assign version_byte = first ? byte_at(data_q, 14) : byte_at(data_q, 2);
  assign port_offset = ihl_here ?
      (vlan ? PortOffsetVlan : PortOffsetUntagged) + FrameOffsetWidth'({version_byte[3:0], 2'b00}) :
      port_offset_q;

  // Fixed header checks of beats 0 and 1
  logic [15:0] inner_type;
  logic [15:0] fragment;
  logic [ 7:0] protocol;
  logic        header_check;

  assign inner_type = {byte_at(data_q, 0), byte_at(data_q, 1)};
  assign fragment = vlan_q ? {byte_at(
      data_q, 8
  ), byte_at(
      data_q, 9
  )} : {byte_at(
      data_q, 4
  ), byte_at(
      data_q, 5
  )};
  assign protocol = vlan_q ? byte_at(data_q, 11) : byte_at(data_q, 7);

  // UDP port and length share one aligned 32-bit group
  logic                 udp_here;
  logic [ PortWidth-1:0] udp_port;
  logic [          15:0] udp_length;
  logic [GroupWidth-1:0] udp_group;

  assign udp_here = udp_here_q;

  always_comb begin
    udp_group = '0;
    for (int g = 0; g < BeatGroups; g++) begin
      udp_group = udp_group | (udp_group_q[g] ? data_q[GroupWidth*g+:GroupWidth] : '0);
    end
  end

  assign udp_port = {udp_group[7:0], udp_group[15:8]};
  assign udp_length = {udp_group[23:16], udp_group[31:24]};

  always_comb begin
    header_check = 1'b1;
    if (first) begin
      header_check = ether_type == EtherTypeIpv4 || ether_type == EtherTypeVlan;
      if (!vlan) begin
        header_check = header_check && version_byte[7:4] == IpVersion &&
            version_byte[3:0] >= MinimumIhl;
      end
    end else if (index == 1) begin
      if (vlan_q) begin
        header_check = inner_type == EtherTypeIpv4 && version_byte[7:4] == IpVersion &&
            version_byte[3:0] >= MinimumIhl;
      end
      header_check = header_check && (fragment & FragmentMask) == '0 && protocol == ProtocolUdp;
    end
    if (udp_here && udp_length < MinimumUdpLength) header_check = 1'b0;
  end

  // Header checksum over the words of this beat
  logic [FrameOffsetWidth-1:0] header_end;
  logic [    WordSumWidth-1:0] word_sum;
  logic [   ChecksumWidth-1:0] checksum_next;

  assign header_end = port_offset_q - PortToHeaderEnd;

  // Mask the header words of the beat
  logic [BeatWords-1:0][WordSumWidth-1:0] header_word;

  for (genvar i = 0; i < BeatWords; i++) begin : g_header_word
    logic [FrameOffsetWidth-1:0] word_offset;

    assign word_offset = {index, PositionWidth'(2 * i)};
    assign header_word[i] = word_offset >= ip_start && (index <= 1 || word_offset < header_end) ?
        WordSumWidth'({byte_at(data_q, 2 * i), byte_at(data_q, 2 * i + 1)}) : '0;
  end

  // Add them in a balanced tree
  localparam int unsigned SumLevels = $clog2(BeatWords);

  for (genvar level = 0; level <= SumLevels; level++) begin : g_sum
    localparam int unsigned Nodes = BeatWords >> level;

    logic [Nodes-1:0][WordSumWidth-1:0] sum;

    for (genvar n = 0; n < Nodes; n++) begin : g_node
      if (level == 0) begin : g_leaf
        assign sum[n] = header_word[n];
      end else begin : g_pair
        assign sum[n] = g_sum[level-1].sum[2*n] + g_sum[level-1].sum[2*n+1];
      end
    end
  end

  assign word_sum = g_sum[SumLevels].sum[0] + (first ? '0 : WordSumWidth'(checksum_q));
  assign checksum_next = ChecksumWidth'(word_sum[15:0]) +
      ChecksumWidth'(word_sum[WordSumWidth-1:16]);

  // Destination address and filter
  logic                    address_here;
  logic [AddressWidth-1:0] address;
  logic [ CFG.filters-1:0] group_match;
  logic                    filter_pass;

  assign address_here = !first && index == 2;
  assign address = vlan_q ? {byte_at(
      data_q, 2
  ), byte_at(
      data_q, 3
  ), byte_at(
      data_q, 4
  ), byte_at(
      data_q, 5
  )} : {address_high_q, byte_at(
      data_q, 0
  ), byte_at(
      data_q, 1
  )};

  logic [ CFG.filters-1:0] filter_hit;

  for (genvar k = 0; k < CFG.filters; k++) begin : g_filter
    assign group_match[k] = address_here ? frame_config_q.filter[k].group == address :
        group_match_q[k];
    assign filter_hit[k] = frame_config_q.filter[k].enable &&
        (!frame_config_q.filter[k].port_enable || frame_config_q.filter[k].port == udp_port) &&
        (!frame_config_q.filter[k].group_enable || group_match[k]);
  end

  assign filter_pass = |filter_hit;

  // Lowest matching entry names the channel
  logic [FilterIndexWidth-1:0] channel;

  always_comb begin
    channel = '0;
    for (int k = CFG.filters - 1; k >= 0; k--) begin
      if (filter_hit[k]) channel = FilterIndexWidth'(k);
    end
  end

  // Payload geometry
  logic [FrameOffsetWidth-1:0] payload_offset;
  logic                        start;
  logic [ PayloadEndWidth-1:0] udp_end;
  logic [ PayloadEndWidth-1:0] payload_end;
  logic                        live;
  logic                        payload_ends;
  logic                        finish;
  logic [      CountWidth-1:0] end_count;
  logic [      CountWidth-1:0] finish_position;

  assign payload_offset = port_offset_q + PortToPayload;
  assign start = valid && start_q;

  // The UDP length can sit in the payload's first beat, so its end is taken from the beat itself.
  assign udp_end = PayloadEndWidth'(udp_length) +
      PayloadEndWidth'(port_offset_q[PositionWidth-1:0]) - PayloadEndWidth'(PortToHeaderEnd);
  assign payload_end = udp_here ? udp_end : payload_end_q;
  assign live = start || live_q;

  // Find the end in that beat from the low five bits of the UDP length and a zero test of the
  // rest. Only an end below 32 can fall in the beat, and the narrow sum is much shorter.
  logic                          udp_short;
  logic signed [NarrowWidth-1:0] udp_end_low;
  logic                          udp_ends;
  logic [        CountWidth-1:0] udp_count;

  assign udp_short = udp_length[15:CountWidth] == '0;
  assign udp_end_low = signed'(NarrowWidth'(udp_length[CountWidth-1:0])) + end_bias_q;
  assign udp_ends = udp_short && udp_end_low >= 0 && udp_end_low <= NarrowWidth'(BeatBytes);
  assign udp_count = !udp_short || udp_end_low < 0 || udp_end_low >= NarrowWidth'(BeatBytes) ?
      CountWidth'(BeatBytes) : CountWidth'(udp_end_low);

  assign payload_ends = udp_here ? udp_ends : payload_ends_q;
  assign end_count = udp_here ? udp_count : end_count_q;
  assign finish = valid && live && (payload_ends || last_q);
  assign finish_position = end_count < keep_count ? end_count : keep_count;

  // Datagram verdict, final from the beat after the payload start
  assign beat_o.valid = valid;
  assign beat_o.data = data_q;
  assign beat_o.first = first;
  assign beat_o.last = last_q;
  assign beat_o.start = start;
  assign beat_o.start_position = start_position_q;
  assign beat_o.verdict = header_ok_q && filter_pass_q && checksum_ok;
  assign beat_o.channel = channel_q;
  assign beat_o.tag = tag_q;

  // Payload end, the only part of the beat decoded in its capture cycle
  assign beat_end_o.finish = finish;
  assign beat_end_o.finish_position = finish_position;

  // Frame end facts for the counters
  logic udp_complete;
  logic truncated;

  assign udp_complete = ihl_known_q && !first &&
      (index > payload_offset[FrameOffsetWidth-1:PositionWidth] ||
       (index == payload_offset[FrameOffsetWidth-1:PositionWidth] &&
        keep_count >= CountWidth'(payload_offset[PositionWidth-1:0])));
  assign truncated = (length_known_q || udp_here) && payload_end > PayloadEndWidth'(keep_count);

  // Decide the parse results of the next beat
  logic [  BeatIndexWidth-1:0] index_next;
  logic                        ihl_known_next;
  logic                        header_next;
  logic [FrameOffsetWidth-1:0] payload_offset_next;
  logic [ PayloadEndWidth-1:0] end_next;
  logic                        next_in_frame;

  assign index_next = index == BeatIndexWidth'(MaxBeatIndex) ? index : index + 1'b1;
  assign ihl_known_next = (!first && ihl_known_q) || ihl_here;
  assign header_next = (first || header_ok_q) && header_check;
  assign payload_offset_next = port_offset + PortToPayload;
  assign end_next = payload_end > PayloadEndWidth'(BeatBytes) ?
      payload_end - PayloadEndWidth'(BeatBytes) : '0;
  assign next_in_frame = !last_q && ihl_known_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q          <= 1'b0;
      start_position_q <= PortToPayload[PositionWidth-1:0];
      udp_here_q       <= 1'b0;
      udp_group_q      <= BeatGroups'(1);
      end_bias_q       <= -NarrowWidth'(PortToHeaderEnd);
      payload_ends_q   <= 1'b1;
      end_count_q      <= '0;
      checksum_ok      <= 1'b0;
    end else if (valid) begin
      start_q <= next_in_frame && header_next &&
          index_next == payload_offset_next[FrameOffsetWidth-1:PositionWidth];
      start_position_q <= payload_offset_next[PositionWidth-1:0];
      udp_here_q <= next_in_frame && index_next == port_offset[FrameOffsetWidth-1:PositionWidth];
      udp_group_q <= BeatGroups'(1) << port_offset[PositionWidth-1:2];
      end_bias_q <= signed'(NarrowWidth'(port_offset[PositionWidth-1:0])) -
          NarrowWidth'(PortToHeaderEnd);
      payload_ends_q <= end_next <= PayloadEndWidth'(BeatBytes);
      end_count_q <= end_next >= PayloadEndWidth'(BeatBytes) ? CountWidth'(BeatBytes) :
          CountWidth'(end_next);
      checksum_ok <= checksum_next == ChecksumGood;
    end
  end

  // Update parse state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q        <= 1'b1;
      index_q        <= '0;
      vlan_q         <= 1'b0;
      header_ok_q    <= 1'b0;
      ihl_known_q    <= 1'b0;
      port_offset_q  <= '0;
      checksum_q     <= '0;
      address_high_q <= '0;
      group_match_q  <= '0;
      filter_pass_q  <= 1'b0;
      channel_q      <= '0;
      length_known_q <= 1'b0;
      payload_end_q  <= '0;
      live_q         <= 1'b0;
      tag_q          <= '1;
    end else if (valid) begin
      first_q       <= last_q;
      index_q       <= index_next;
      vlan_q        <= vlan;
      header_ok_q   <= (first || header_ok_q) && header_check;
      ihl_known_q   <= ihl_known_next;
      port_offset_q <= port_offset;
      checksum_q    <= checksum_next;
      if (index == 1) address_high_q <= {byte_at(data_q, 14), byte_at(data_q, 15)};
      group_match_q <= group_match;
      if (first) filter_pass_q <= 1'b0;
      else if (udp_here) filter_pass_q <= filter_pass;
      if (udp_here) channel_q <= channel;
      length_known_q <= (!first && length_known_q) || udp_here;
      payload_end_q  <= end_next;
      live_q <= live && !finish;
      if (first) tag_q <= tag_q + 1'b1;
    end
  end

  // Sample the global configuration with the first beat
  always_ff @(posedge clk) begin
    if (valid && first) frame_config_q <= config_sample_q;
  end

  assign gcfg_o = frame_config_q;

  // Frame status at E1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_o <= '0;
    end else begin
      frame_o.start     <= valid && first;
      frame_o.finish    <= valid && last_q;
      frame_o.fcs_error <= valid && last_q && user_q[0];
      if (valid && first) begin
        frame_o.tag       <= tag_q + 1'b1;
        frame_o.timestamp <= user_q;
      end
    end
  end

  // Frame end, counted a cycle later once the checksum is final
  logic end_q;
  logic end_runt_q;
  logic end_complete_q;
  logic end_truncated_q;
  logic end_fcs_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_q           <= 1'b0;
      end_runt_q      <= 1'b0;
      end_complete_q  <= 1'b0;
      end_truncated_q <= 1'b0;
      end_fcs_q       <= 1'b0;
    end else begin
      end_q           <= valid && last_q;
      end_runt_q      <= first;
      end_complete_q  <= udp_complete;
      end_truncated_q <= truncated;
      end_fcs_q       <= user_q[0];
    end
  end

  logic datagram;
  assign datagram = end_q && !end_runt_q && end_complete_q && header_ok_q && checksum_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_o <= '0;
    end else begin
      count_o.frame     <= end_q;
      count_o.discarded <= end_q && !datagram;
      count_o.filtered  <= datagram && !filter_pass_q;
      count_o.truncated <= datagram && filter_pass_q && end_truncated_q;
      count_o.fcs_error <= end_q && end_fcs_q;
    end
  end

  // Assertions
  property p_start_ahead;
    @(posedge clk) disable iff (!rst_n)
      start_q == (!first && ihl_known_q && header_ok_q &&
                  index == payload_offset[FrameOffsetWidth-1:PositionWidth]) &&
      start_position_q == payload_offset[PositionWidth-1:0];
  endproperty
  a_start_ahead :
  assert property (p_start_ahead);

  property p_udp_ahead;
    @(posedge clk) disable iff (!rst_n)
      udp_here_q == (!first && ihl_known_q &&
                     index == port_offset_q[FrameOffsetWidth-1:PositionWidth]) &&
      udp_group_q == BeatGroups'(1) << port_offset_q[PositionWidth-1:2] &&
      end_bias_q == signed'(NarrowWidth'(port_offset_q[PositionWidth-1:0])) -
          NarrowWidth'(PortToHeaderEnd);
  endproperty
  a_udp_ahead :
  assert property (p_udp_ahead);

  property p_end_ahead;
    @(posedge clk) disable iff (!rst_n)
      payload_ends_q == (payload_end_q <= PayloadEndWidth'(BeatBytes)) &&
      end_count_q == (payload_end_q >= PayloadEndWidth'(BeatBytes) ? CountWidth'(BeatBytes) :
                      CountWidth'(payload_end_q)) &&
      checksum_ok == (checksum_q == ChecksumGood);
  endproperty
  a_end_ahead :
  assert property (p_end_ahead);

  property p_channel_matches;
    @(posedge clk) disable iff (!rst_n)
      valid && udp_here && filter_pass |-> filter_hit[channel] &&
          (filter_hit & ~({CFG.filters{1'b1}} << channel)) == '0;
  endproperty
  a_channel_matches :
  assert property (p_channel_matches);

  property p_ready_after_reset;
    @(posedge clk) disable iff (!rst_n) ready_q |=> s_axis_tready;
  endproperty
  a_ready_after_reset :
  assert property (p_ready_after_reset);

  property p_keep_contiguous;
    @(posedge clk) disable iff (!rst_n)
      valid |-> (last_q ? ((keep_q & (keep_q + 1'b1)) == '0 && keep_q[0]) : &keep_q);
  endproperty
  a_keep_contiguous :
  assert property (p_keep_contiguous);

  property p_start_when_idle;
    @(posedge clk) disable iff (!rst_n) start |-> !live_q;
  endproperty
  a_start_when_idle :
  assert property (p_start_when_idle);

  property p_finish_with_frame;
    @(posedge clk) disable iff (!rst_n) valid && last_q && live |-> finish;
  endproperty
  a_finish_with_frame :
  assert property (p_finish_with_frame);

  property p_finish_after_start_beat;
    @(posedge clk) disable iff (!rst_n) finish && !start |-> finish_position != '0;
  endproperty
  a_finish_after_start_beat :
  assert property (p_finish_after_start_beat);

  logic frame_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) frame_open_q <= 1'b0;
    else if (frame_o.start || frame_o.finish) frame_open_q <= !frame_o.finish;
  end

  property p_frame_pulses;
    @(posedge clk) disable iff (!rst_n)
      (frame_o.start ^ frame_open_q) || (frame_o.finish && !frame_o.start) || !frame_o.start;
  endproperty
  a_frame_pulses :
  assert property (p_frame_pulses);

endmodule
