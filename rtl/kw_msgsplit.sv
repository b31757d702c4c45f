// Message delineation

module kw_msgsplit
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter type gcfg_t = logic,
    parameter type beat_t = logic,
    parameter type beat_end_t = logic,
    parameter type split_t = logic,
    parameter type ctxs_t = logic,
    parameter type acc_t = logic,
    parameter type cnt_split_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Framing of the current frame
    input gcfg_t gcfg_i,

    // Beat in its capture cycle
    input beat_t     beat_i,
    input beat_end_t beat_end_i,

    // Active context, sampled at acceptance
    input ctxs_t ctx_i,

    output split_t     split_o,
    output acc_t       accept_o,
    output cnt_split_t count_o
);

  localparam int unsigned PositionWidth = $clog2(BeatBytes);
  localparam int unsigned WindowPositionWidth = $clog2(WindowBytes);
  localparam int unsigned MessageOffsetWidth = DescOffsetWidth + 1;
  localparam int unsigned DistanceWidth = 18;
  localparam int unsigned CountWidth = kw_idx_w(CFG.messages + 1);
  localparam int unsigned MinimumMessage = 16;
  localparam int unsigned LastLengthOffset = BeatBytes - 1;
  localparam logic [MessageOffsetWidth-1:0] MaxOffset = '1;

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_HEADER,
    PHASE_MESSAGE
  } phase_e;

  typedef logic signed [DistanceWidth-1:0] distance_t;

  // Delineation state for the next beat
  phase_e                              phase_q;
  logic                                lookup_q;
  logic      [WindowPositionWidth-1:0] open_start_q;
  logic      [WindowPositionWidth-1:0] length_position_q;
  distance_t                           remaining_q;
  logic      [ MessageOffsetWidth-1:0] offset_q;
  logic      [         CountWidth-1:0] count_q;
  logic      [      SequenceWidth-1:0] sequence_q;
  logic                                last_context_q;
  logic                                model_seen_q;
  logic                                reject_q;
  logic      [          DataWidth-1:0] previous_q;

  // Window of the previous and current beat
  logic      [        2*DataWidth-1:0] window;
  assign window = {beat_i.data, previous_q};

  always_ff @(posedge clk) begin
    if (beat_i.valid) previous_q <= beat_i.data;
  end

  // Length field of the message at its first slot
  logic      [ 7:0] length_low;
  logic      [ 7:0] length_high;
  logic      [15:0] length_field;
  distance_t        message_length;
  distance_t        message_end;

  // A wide field at offset 15 would need message byte 16, so that byte reads as zero.
  assign length_low = window[8*length_position_q+:8];
  assign length_high = gcfg_i.length_offset == PositionWidth'(LastLengthOffset) ? 8'h00 :
      window[8*(length_position_q+1'b1)+:8];
  assign length_field = !gcfg_i.length_wide ? {8'h00, length_low} :
      gcfg_i.length_big_endian ? {length_low, length_high} : {length_high, length_low};
  assign message_length = distance_t'(length_field) + distance_t'(signed'(gcfg_i.length_adjust));
  assign message_end = message_length + distance_t'(open_start_q) - distance_t'(BeatBytes);

  // A first beat starts a new frame whatever state the stream left. The previous frame of the
  // merged stream can stop without its last beat when the line arbiter cuts it, and nothing of
  // such a frame was accepted.
  logic   restart;
  logic   lookup;
  phase_e phase;

  assign restart = beat_i.valid && beat_i.first;
  assign lookup  = lookup_q && !restart;
  assign phase   = restart ? PHASE_IDLE : phase_q;

  // Acceptance at the first slot
  logic byte15_present;
  logic accept;
  logic reject_first;
  logic swap;

  assign byte15_present = !beat_end_i.finish ||
      {1'b0, open_start_q} <= {1'b0, beat_end_i.finish_position};
  assign accept = beat_i.valid && lookup && beat_i.verdict &&
      count_q < CountWidth'(CFG.messages) && byte15_present &&
      message_length >= distance_t'(MinimumMessage);
  assign reject_first = beat_i.valid && lookup && !accept;
  assign swap = ctx_i.model_valid && (!model_seen_q || ctx_i.active != last_context_q);

  // Boundary of the open unit (header or message) in this beat
  logic      unit_live;
  logic      unit_message;
  distance_t unit_end;

  always_comb begin
    unit_live    = 1'b0;
    unit_message = 1'b0;
    unit_end     = '0;
    if (lookup) begin
      unit_live    = accept;
      unit_message = 1'b1;
      unit_end     = message_end;
    end else if (phase != PHASE_IDLE) begin
      unit_live    = 1'b1;
      unit_message = phase == PHASE_MESSAGE;
      unit_end     = remaining_q;
    end else if (beat_i.start) begin
      unit_live = 1'b1;
      unit_end  = distance_t'(beat_i.start_position) + distance_t'(gcfg_i.header_length);
    end
  end

  logic                           ends_here;
  logic                           ends_at_next;
  logic                           remnant;
  logic [WindowPositionWidth-1:0] next_start;

  assign ends_here = unit_end < distance_t'(BeatBytes);
  assign ends_at_next = unit_end == distance_t'(BeatBytes);
  assign remnant = beat_i.valid && beat_end_i.finish && unit_live && ends_here &&
      unit_end < distance_t'(beat_end_i.finish_position);
  assign next_start = ends_here ? WindowPositionWidth'(unit_end) : WindowPositionWidth'(BeatBytes);

  // Slot of the message that holds byte 0 of this beat
  logic                               slot_valid;
  distance_t                          slot_end;
  logic                               slot_last;
  logic      [MessageOffsetWidth-1:0] slot_offset;
  logic      [MessageOffsetWidth-1:0] offset_next;

  assign slot_valid = beat_i.valid && (accept || (!lookup && phase == PHASE_MESSAGE));
  assign slot_end = beat_end_i.finish && distance_t'(beat_end_i.finish_position) < unit_end ?
      distance_t'(beat_end_i.finish_position) : unit_end;
  assign slot_last = slot_valid && slot_end <= distance_t'(BeatBytes);
  assign slot_offset = lookup ?
      MessageOffsetWidth'(BeatBytes) - MessageOffsetWidth'(open_start_q) : offset_q;
  assign offset_next = slot_offset > MaxOffset - MessageOffsetWidth'(BeatBytes) ? MaxOffset :
      slot_offset + MessageOffsetWidth'(BeatBytes);

  // Advance the delineation state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q           <= PHASE_IDLE;
      lookup_q          <= 1'b0;
      open_start_q      <= '0;
      length_position_q <= '0;
      remaining_q       <= '0;
      offset_q          <= '0;
      count_q           <= '0;
    end else if (beat_i.valid) begin
      offset_q <= offset_next;
      if (beat_i.start) count_q <= '0;
      else if (accept) count_q <= count_q + 1'b1;
      if (!unit_live || beat_end_i.finish) begin
        phase_q  <= PHASE_IDLE;
        lookup_q <= 1'b0;
      end else if (ends_here || ends_at_next) begin
        phase_q           <= PHASE_MESSAGE;
        lookup_q          <= 1'b1;
        open_start_q      <= next_start;
        length_position_q <= next_start + WindowPositionWidth'(gcfg_i.length_offset);
      end else begin
        phase_q     <= unit_message ? PHASE_MESSAGE : PHASE_HEADER;
        lookup_q    <= 1'b0;
        remaining_q <= unit_end - distance_t'(BeatBytes);
      end
    end
  end

  // Sequence numbers and context of accepted messages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequence_q     <= '0;
      last_context_q <= 1'b0;
      model_seen_q   <= 1'b0;
    end else if (accept) begin
      sequence_q     <= sequence_q + 1'b1;
      last_context_q <= ctx_i.active;
      model_seen_q   <= model_seen_q || ctx_i.model_valid;
    end
  end

  // Window and first-slot start for the type lookup, in the capture cycle. The lookup flag is left
  // ungated by the beat's valid to keep it a register. It holds through a gap, and kw_extract
  // repeats the lookup on the valid beat that follows.
  assign split_o.previous = previous_q;
  assign split_o.current  = beat_i.data;
  assign split_o.lookup   = lookup_q;
  assign split_o.start    = open_start_q;

  // Message map one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_o.valid            <= 1'b0;
      split_o.first            <= 1'b0;
      split_o.last             <= 1'b0;
      split_o.offset           <= '0;
      split_o.finish           <= '0;
      split_o.message_sequence <= '0;
      split_o.context_id       <= 1'b0;
      split_o.parity           <= 1'b0;
      split_o.swap             <= 1'b0;
      split_o.no_model         <= 1'b0;
      split_o.tag              <= '0;
    end else begin
      split_o.valid  <= slot_valid;
      split_o.first  <= accept;
      split_o.last   <= slot_last;
      split_o.offset <= slot_offset;
      split_o.finish <= PositionWidth'(slot_end - 1'b1);
      if (accept) begin
        split_o.message_sequence <= sequence_q;
        split_o.context_id       <= ctx_i.active;
        split_o.parity           <= sequence_q[0];
        split_o.swap             <= swap;
        split_o.no_model         <= !ctx_i.model_valid;
        split_o.tag              <= beat_i.tag;
      end
    end
  end

  // Track the frame of the merged stream to tell a cut frame from one that ended
  logic open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= 1'b0;
    else if (beat_i.valid) open_q <= !beat_i.last;
  end

  // Acceptance report and counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_o.accept     <= 1'b0;
      accept_o.context_id <= 1'b0;
      accept_o.swap       <= 1'b0;
      reject_q            <= 1'b0;
      count_o             <= '0;
    end else begin
      accept_o.accept     <= accept;
      accept_o.context_id <= ctx_i.active;
      accept_o.swap       <= accept && swap;
      reject_q            <= reject_first || remnant;
      count_o.accepted    <= accept;
      // The verdict of a datagram that ends in its first payload beat is final one cycle later.
      // A frame that was cut has no verdict of its own in the next beat, which belongs to the
      // frame that replaced it.
      count_o.rejected    <= reject_q && beat_i.verdict && !(restart && open_q);
    end
  end

  assign accept_o.next_sequence = sequence_q;

  // Framing fields only; filters and the type offset belong to other units
  logic unused_config;
  assign unused_config = ^{gcfg_i.filter, gcfg_i.type_offset, beat_i.channel};

  // Assertions
  property p_accept_at_lookup;
    @(posedge clk) disable iff (!rst_n) accept |-> lookup_q && phase_q == PHASE_MESSAGE;
  endproperty
  a_accept_at_lookup :
  assert property (p_accept_at_lookup);

  property p_start_when_idle;
    @(posedge clk) disable iff (!rst_n) beat_i.valid && beat_i.start |-> phase_q == PHASE_IDLE;
  endproperty
  a_start_when_idle :
  assert property (p_start_when_idle);

  property p_unit_end_ahead;
    @(posedge clk) disable iff (!rst_n) beat_i.valid && unit_live |-> unit_end > 0;
  endproperty
  a_unit_end_ahead :
  assert property (p_unit_end_ahead);

  property p_message_limit;
    @(posedge clk) disable iff (!rst_n) count_q <= CountWidth'(CFG.messages);
  endproperty
  a_message_limit :
  assert property (p_message_limit);

  property p_one_rejection;
    @(posedge clk) disable iff (!rst_n) !(reject_first && remnant);
  endproperty
  a_one_rejection :
  assert property (p_one_rejection);

  // Nothing of a frame that leaves the stream without its last beat was accepted
  property p_cut_before_messages;
    @(posedge clk) disable iff (!rst_n)
      restart && open_q |-> !(phase_q == PHASE_MESSAGE && !lookup_q);
  endproperty
  a_cut_before_messages :
  assert property (p_cut_before_messages);

  property p_idle_after_frame;
    @(posedge clk) disable iff (!rst_n) beat_i.valid && beat_i.last |=> phase_q == PHASE_IDLE;
  endproperty
  a_idle_after_frame :
  assert property (p_idle_after_frame);

  property p_slot_of_accepted;
    @(posedge clk) disable iff (!rst_n) split_o.valid && !split_o.first |-> $past(
        phase_q == PHASE_MESSAGE && !lookup_q
    );
  endproperty
  a_slot_of_accepted :
  assert property (p_slot_of_accepted);

  property p_sequence_steps;
    @(posedge clk) disable iff (!rst_n) accept |=> sequence_q == $past(
        sequence_q
    ) + 1'b1;
  endproperty
  a_sequence_steps :
  assert property (p_sequence_steps);

endmodule
