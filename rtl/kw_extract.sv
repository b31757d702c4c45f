// Field extraction

module kw_extract
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter type gcfg_t = logic,
    parameter type split_t = logic,
    parameter type ctxs_t = logic,
    parameter type slot_t = logic,
    parameter type keyq_t = logic,
    parameter type keyq_copies_t = logic,
    parameter type lsel_bus_t = logic,
    parameter type field_bus_t = logic,
    parameter type shw_t = logic,
    parameter type rbq_t = logic,
    parameter type rbd_t = logic,
    parameter type cnt_extract_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Type offset of the current frame
    input gcfg_t gcfg_i,

    // Window at E0 and message map at E1
    input split_t split_i,

    // Active context, which a message takes at its first slot
    input ctxs_t ctx_i,

    // Shadow write and readback
    input  shw_t shadow_i,
    input  rbq_t readback_i,
    output rbd_t readback_o,

    // Slot, key and lane selects at E2
    output slot_t        slot_o,
    output keyq_copies_t key_o,
    output lsel_bus_t    select_o,

    // Field lanes at E3
    output field_bus_t   field_o,
    output cnt_extract_t count_o
);

  `include "kw_widths.svh"

  localparam int unsigned HalfLanes = CFG.field_lanes;
  localparam int unsigned PositionWidth = $clog2(BeatBytes);
  localparam int unsigned WindowPositionWidth = $clog2(WindowBytes);
  localparam int unsigned MessageOffsetWidth = DescOffsetWidth + 1;
  localparam int unsigned DifferenceWidth = MessageOffsetWidth + 1;
  localparam int unsigned LengthWidth = 3;
  localparam int unsigned FieldBytes = 8;
  localparam int unsigned KeyBytes = KeyWidth / 8;
  localparam int unsigned OrderWidth = kw_idx_w(CFG.descriptors + 1);
  localparam int unsigned OverflowWidth = $bits(count_o.field_overflow);

  typedef struct packed {
    logic                          enable;
    logic                          signed_value;
    logic                          big_endian;
    logic [LengthWidth-1:0]        length_m1;
    logic [MessageOffsetWidth-1:0] finish;
  } desc_t;

  typedef struct packed {
    logic                        context_id;
    logic                        unknown;
    logic [TypeIndexWidth-1:0]   index;
    logic [DescIndexWidth-1:0]   key;
    logic [DescIndexWidth-1:0]   trigger;
    desc_t [CFG.descriptors-1:0] descriptors;
  } entry_t;

  // Byte geometry of one field lane
  typedef struct packed {
    logic [WindowPositionWidth-1:0] finish;
    logic [LengthWidth-1:0]         length_m1;
    logic                           big_endian;
    logic                           signed_value;
  } gather_t;

  typedef logic signed [DifferenceWidth-1:0] difference_t;

  // Type lookup at E0, in the context that kw_msgsplit gives the slot in the same cycle
  logic   [        2*DataWidth-1:0] window_e0;
  logic   [WindowPositionWidth-1:0] type_position;
  logic   [      TypeCodeWidth-1:0] type_byte;
  logic                             context_e0;
  entry_t                           entry;

  assign window_e0 = {split_i.current, split_i.previous};
  assign type_position = split_i.start + WindowPositionWidth'(gcfg_i.type_offset);
  assign type_byte = window_e0[8*type_position+:8];
  assign context_e0 = split_i.lookup ? ctx_i.active : split_i.context_id;

  kw_extract_table #(
      .CFG    (CFG),
      .shw_t  (shw_t),
      .rbq_t  (rbq_t),
      .rbd_t  (rbd_t),
      .entry_t(entry_t)
  ) u_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .shadow_i   (shadow_i),
      .readback_i (readback_i),
      .readback_o (readback_o),
      .lookup_i   (split_i.lookup),
      .type_byte_i(type_byte),
      .context_i  (context_e0),
      .entry_o    (entry)
  );

  // Window at E1
  logic [2*DataWidth-1:0] window_e1;

  always_ff @(posedge clk) begin
    window_e1 <= window_e0;
  end

  // Type entry of the slot's message
  entry_t slot_entry;
  logic   known;

  assign slot_entry = entry;
  assign known = split_i.valid && !split_i.no_model && !slot_entry.unknown;

  // Place each descriptor relative to the slot
  difference_t [CFG.descriptors-1:0] difference;
  logic        [CFG.descriptors-1:0] in_current;
  logic        [CFG.descriptors-1:0] in_previous;
  logic        [CFG.descriptors-1:0] candidate_current;
  logic        [CFG.descriptors-1:0] candidate_previous;

  function automatic difference_t relative(input logic [MessageOffsetWidth-1:0] finish,
                                           input logic [MessageOffsetWidth-1:0] offset);
    return difference_t'({1'b0, finish}) - difference_t'({1'b0, offset});
  endfunction

  // A byte is in the slot's own beat when it is present, and in the deferred partial beat
  // only in a first slot.
  function automatic logic current_beat(input difference_t value, input logic last,
                                        input logic [PositionWidth-1:0] finish);
    return value >= 0 && value < difference_t'(BeatBytes) &&
        (!last || value[PositionWidth-1:0] <= finish);
  endfunction

  always_comb begin
    for (int d = 0; d < CFG.descriptors; d++) begin
      difference[d] = relative(slot_entry.descriptors[d].finish, split_i.offset);
      in_current[d] = current_beat(difference[d], split_i.last, split_i.finish);
      in_previous[d] = split_i.first && difference[d] < 0;
      candidate_current[d] = known && slot_entry.descriptors[d].enable && in_current[d];
      candidate_previous[d] = known && slot_entry.descriptors[d].enable && in_previous[d];
    end
  end

  // Order the descriptors by end offset, then by index
  logic [CFG.descriptors-1:0][CFG.descriptors-1:0] ahead;

  for (genvar d = 0; d < CFG.descriptors; d++) begin : g_order
    for (genvar e = 0; e < CFG.descriptors; e++) begin : g_pair
      // Compare each pair once, because of two distinct descriptors exactly one is ahead
      if (e < d) begin : g_lower
        assign ahead[d][e] = slot_entry.descriptors[e].finish <= slot_entry.descriptors[d].finish;
      end else if (e > d) begin : g_higher
        assign ahead[d][e] = !ahead[e][d];
      end else begin : g_self
        assign ahead[d][e] = 1'b0;
      end
    end
  end

  // Count the candidates ahead of each descriptor with adder trees
  logic [CFG.descriptors-1:0][OrderWidth-1:0] rank_current;
  logic [CFG.descriptors-1:0][OrderWidth-1:0] rank_previous;

  for (genvar d = 0; d < CFG.descriptors; d++) begin : g_rank
    kw_count_ones #(
        .WIDTH      (CFG.descriptors),
        .COUNT_WIDTH(OrderWidth)
    ) u_rank_current (
        .bits_i (ahead[d] & candidate_current),
        .count_o(rank_current[d])
    );

    kw_count_ones #(
        .WIDTH      (CFG.descriptors),
        .COUNT_WIDTH(OrderWidth)
    ) u_rank_previous (
        .bits_i (ahead[d] & candidate_previous),
        .count_o(rank_previous[d])
    );
  end

  // Key and trigger
  desc_t       key_desc;
  desc_t       trigger_desc;
  difference_t key_difference;
  difference_t trigger_difference;
  logic        key_in;
  logic        trigger_in;
  logic        trigger_missing;

  assign key_desc = slot_entry.descriptors[slot_entry.key];
  assign trigger_desc = slot_entry.descriptors[slot_entry.trigger];
  assign key_difference = relative(key_desc.finish, split_i.offset);
  assign trigger_difference = relative(trigger_desc.finish, split_i.offset);
  assign key_in = known && key_desc.enable && (current_beat(
      key_difference, split_i.last, split_i.finish
  ) || (split_i.first && key_difference < 0));
  assign trigger_in = known && trigger_desc.enable && (current_beat(
      trigger_difference, split_i.last, split_i.finish
  ) || (split_i.first && trigger_difference < 0));
  assign trigger_missing = !known || !trigger_desc.enable ||
      trigger_difference > difference_t'(split_i.finish);

  // Gather the key from the window, zero-filled above its length, so that the CAM compares at once
  logic [WindowPositionWidth-1:0]      key_finish;
  logic [           KeyBytes-1:0][7:0] key_bytes;

  assign key_finish = WindowPositionWidth'(key_difference + difference_t'(BeatBytes));

  for (genvar j = 0; j < KeyBytes; j++) begin : g_key_byte
    logic [WindowPositionWidth-1:0] position;

    assign position = key_desc.big_endian ? key_finish - WindowPositionWidth'(j) :
        key_finish - WindowPositionWidth'(key_desc.length_m1) + WindowPositionWidth'(j);
    if (j == 0) begin : g_first
      assign key_bytes[j] = window_e1[8*position+:8];
    end else begin : g_more
      assign key_bytes[j] = LengthWidth'(j) <= key_desc.length_m1 ? window_e1[8*position+:8] : '0;
    end
  end

  // Key request, copied for each group of CAM entries
  keyq_t key_next;

  always_comb begin
    key_next = '0;
    if (key_in) begin
      key_next.valid = 1'b1;
      key_next.key   = key_bytes;
    end
  end

  // Give each lane the one candidate of its half with its rank
  lsel_bus_t                                           select;
  gather_t   [SlotFieldLanes-1:0]                      gather;
  logic      [SlotFieldLanes-1:0][CFG.descriptors-1:0] lane_owner;
  logic      [               1:0][CFG.descriptors-1:0] spill;
  logic      [               1:0][     OrderWidth-1:0] spill_count;
  logic      [ OverflowWidth-1:0]                      overflow;

  for (genvar lane = 0; lane < SlotFieldLanes; lane++) begin : g_fill
    localparam int unsigned Half = lane / HalfLanes;
    localparam logic [OrderWidth-1:0] Rank = OrderWidth'(lane % HalfLanes);

    for (genvar d = 0; d < CFG.descriptors; d++) begin : g_owner
      if (Half == 0) begin : g_previous
        assign lane_owner[lane][d] = candidate_previous[d] && rank_previous[d] == Rank;
      end else begin : g_current
        assign lane_owner[lane][d] = candidate_current[d] && rank_current[d] == Rank;
      end
    end

    always_comb begin
      select[lane] = '0;
      gather[lane] = '0;
      for (int d = 0; d < CFG.descriptors; d++) begin
        if (lane_owner[lane][d]) begin
          select[lane].desc = select[lane].desc | DescIndexWidth'(d);
          select[lane].feeds = select[lane].feeds |
              (slot_entry.descriptors[d].finish <= trigger_desc.finish);
          select[lane].after_key = select[lane].after_key |
              (slot_entry.descriptors[d].finish >= key_desc.finish);
          gather[lane].finish = gather[lane].finish |
              WindowPositionWidth'(difference[d] + difference_t'(BeatBytes));
          gather[lane].length_m1 = gather[lane].length_m1 | slot_entry.descriptors[d].length_m1;
          gather[lane].big_endian = gather[lane].big_endian | slot_entry.descriptors[d].big_endian;
          gather[lane].signed_value = gather[lane].signed_value |
              slot_entry.descriptors[d].signed_value;
        end
      end
      select[lane].valid = |lane_owner[lane];
    end
  end

  // Count the candidates that found no lane
  for (genvar d = 0; d < CFG.descriptors; d++) begin : g_spill
    assign spill[0][d] = candidate_previous[d] && rank_previous[d] >= OrderWidth'(HalfLanes);
    assign spill[1][d] = candidate_current[d] && rank_current[d] >= OrderWidth'(HalfLanes);
  end

  for (genvar half = 0; half < 2; half++) begin : g_spill_count
    kw_count_ones #(
        .WIDTH      (CFG.descriptors),
        .COUNT_WIDTH(OrderWidth)
    ) u_count (
        .bits_i (spill[half]),
        .count_o(spill_count[half])
    );
  end

  assign overflow = OverflowWidth'(spill_count[0]) + OverflowWidth'(spill_count[1]);

  // Slot, key request and selects at E2
  gather_t      [SlotFieldLanes-1:0] gather_q;
  (* keep *)
  keyq_copies_t                      key_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_o   <= '0;
      key_q    <= '0;
      select_o <= '0;
      gather_q <= '0;
      count_o  <= '0;
    end else begin
      slot_o              <= '0;
      slot_o.valid        <= split_i.valid;
      slot_o.first        <= split_i.valid && split_i.first;
      slot_o.last         <= split_i.valid && split_i.last;
      slot_o.outcome      <= split_i.valid && (trigger_in || (split_i.last && trigger_missing));
      slot_o.trigger      <= split_i.valid && trigger_in;
      slot_o.unknown_type <= split_i.valid && !split_i.no_model && slot_entry.unknown;
      slot_o.type_index   <= known ? slot_entry.index : '0;
      if (split_i.valid) begin
        slot_o.message_sequence <= split_i.message_sequence;
        slot_o.context_id       <= split_i.context_id;
        slot_o.parity           <= split_i.parity;
        slot_o.tag              <= split_i.tag;
        slot_o.swap             <= split_i.swap;
        slot_o.no_model         <= split_i.no_model;
      end
      for (int g = 0; g < InstrumentCopies; g++) begin
        key_q[g] <= key_next;
      end
      select_o               <= select;
      gather_q               <= gather;
      count_o.field_overflow <= overflow;
    end
  end

  assign key_o = key_q;

  logic [2*DataWidth-1:0] window_e2;

  always_ff @(posedge clk) begin
    window_e2 <= window_e1;
  end

  // Gather field values at E3
  field_bus_t fields;

  always_comb begin
    logic [WindowPositionWidth-1:0] position;
    logic [       FieldBytes*8-1:0] raw;
    logic                           sign;
    fields = '0;
    for (int lane = 0; lane < SlotFieldLanes; lane++) begin
      raw  = '0;
      sign = 1'b0;
      for (int k = 0; k < FieldBytes; k++) begin
        position = gather_q[lane].big_endian ? gather_q[lane].finish - WindowPositionWidth'(k) :
            gather_q[lane].finish - WindowPositionWidth'(gather_q[lane].length_m1) +
            WindowPositionWidth'(k);
        if (LengthWidth'(k) <= gather_q[lane].length_m1) raw[8*k+:8] = window_e2[8*position+:8];
      end
      sign = gather_q[lane].signed_value && raw[8*gather_q[lane].length_m1+7];
      for (int k = 1; k < FieldBytes; k++) begin
        if (LengthWidth'(k) > gather_q[lane].length_m1) raw[8*k+:8] = {8{sign}};
      end
      fields[lane].select = select_o[lane];
      fields[lane].value  = select_o[lane].valid ? {sign, raw} : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) field_o <= '0;
    else field_o <= fields;
  end

  // Only the type offset of the global configuration is used here
  logic unused_bits;
  assign unused_bits = ^{gcfg_i.filter, gcfg_i.header_length, gcfg_i.length_offset,
                         gcfg_i.length_wide, gcfg_i.length_big_endian, gcfg_i.length_adjust,
                         ctx_i.model_valid, slot_entry.context_id, key_desc.signed_value,
                         trigger_desc.signed_value,
                         trigger_desc.big_endian, trigger_desc.length_m1};

  // Assertions
  logic message_open_q;
  logic outcome_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      message_open_q <= 1'b0;
      outcome_seen_q <= 1'b0;
    end else if (slot_o.valid) begin
      message_open_q <= !slot_o.last;
      outcome_seen_q <= !slot_o.last && (slot_o.outcome || (outcome_seen_q && !slot_o.first));
    end
  end

  property p_first_opens;
    @(posedge clk) disable iff (!rst_n) slot_o.valid |-> slot_o.first == !message_open_q;
  endproperty
  a_first_opens :
  assert property (p_first_opens);

  property p_one_outcome;
    @(posedge clk) disable iff (!rst_n)
      slot_o.valid && !slot_o.first |-> !(slot_o.outcome && outcome_seen_q);
  endproperty
  a_one_outcome :
  assert property (p_one_outcome);

  property p_outcome_by_last;
    @(posedge clk) disable iff (!rst_n)
      slot_o.valid && slot_o.last |-> slot_o.outcome || (outcome_seen_q && !slot_o.first);
  endproperty
  a_outcome_by_last :
  assert property (p_outcome_by_last);

  property p_marks_need_slot;
    @(posedge clk) disable iff (!rst_n)
      (slot_o.outcome || slot_o.first || slot_o.last || key_o[0].valid || select_o != '0) |->
        slot_o.valid;
  endproperty
  a_marks_need_slot :
  assert property (p_marks_need_slot);

  property p_key_in_window;
    @(posedge clk) disable iff (!rst_n)
      key_in |-> key_difference < difference_t'(BeatBytes) &&
        key_difference + difference_t'(BeatBytes) >= difference_t'({1'b0, key_desc.length_m1});
  endproperty
  a_key_in_window :
  assert property (p_key_in_window);

  property p_entry_context;
    @(posedge clk) disable iff (!rst_n) split_i.valid |-> slot_entry.context_id == split_i.context_id;
  endproperty
  a_entry_context :
  assert property (p_entry_context);

  property p_key_known;
    @(posedge clk) disable iff (!rst_n) key_o[0].valid |-> !slot_o.unknown_type && !slot_o.no_model;
  endproperty
  a_key_known :
  assert property (p_key_known);

  for (genvar g = 1; g < InstrumentCopies; g++) begin : g_key_copies
    property p_key_copies_agree;
      @(posedge clk) disable iff (!rst_n) key_o[g] == key_o[0];
    endproperty
    a_key_copies_agree :
    assert property (p_key_copies_agree);
  end

  for (genvar lane = 0; lane < SlotFieldLanes; lane++) begin : g_lane_order
    if (lane % HalfLanes != 0) begin : g_follow
      property p_lanes_packed;
        @(posedge clk) disable iff (!rst_n) select_o[lane].valid |-> select_o[lane-1].valid;
      endproperty
      a_lanes_packed :
      assert property (p_lanes_packed);

      property p_lanes_ordered;
        @(posedge clk) disable iff (!rst_n)
          select_o[lane].valid |->
            gather_q[lane-1].finish < gather_q[lane].finish ||
            (gather_q[lane-1].finish == gather_q[lane].finish &&
             select_o[lane-1].desc < select_o[lane].desc);
      endproperty
      a_lanes_ordered :
      assert property (p_lanes_ordered);
    end
    if (lane < HalfLanes) begin : g_deferred
      property p_deferred_in_first;
        @(posedge clk) disable iff (!rst_n)
          select_o[lane].valid |-> slot_o.first && gather_q[lane].finish < 5'(BeatBytes);
      endproperty
      a_deferred_in_first :
      assert property (p_deferred_in_first);
    end else begin : g_own
      property p_own_in_current;
        @(posedge clk) disable iff (!rst_n)
          select_o[lane].valid |-> gather_q[lane].finish >= 5'(BeatBytes);
      endproperty
      a_own_in_current :
      assert property (p_own_in_current);
    end
  end

endmodule
