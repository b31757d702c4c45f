// Line buffer, frame places and player of the arbiter

module kw_arbiter_line
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter type gcfg_t = logic,
    parameter type beat_t = logic,
    parameter type beat_end_t = logic,
    parameter type frame_t = logic,
    localparam int unsigned NumberWidth = 32,
    localparam int unsigned StampWidth = 32,
    localparam int unsigned ChannelWidth = kw_idx_w(CFG.filters),
    localparam int unsigned IndexWidth = 7,
    localparam int unsigned Frames = CFG.line_buffer_frames
) (
    input logic clk,
    input logic rst_n,

    // Line outputs of kw_ingress
    input gcfg_t     gcfg_i,
    input beat_t     beat_i,
    input beat_end_t beat_end_i,
    input frame_t    frame_i,

    // Settings
    input logic                  enable_i,
    input logic [           7:0] sequence_offset_i,
    input logic                  sequence_wide_i,
    input logic                  sequence_big_endian_i,
    input logic [          31:0] idle_limit_i,
    input logic [StampWidth-1:0] stamp_i,

    // Merge decisions for the first beat at the port in this cycle
    input  logic dual_i,
    input  logic take_i,
    output logic space_ok_o,
    output logic overflow_o,

    // Sequence beat and frame end at the port, of frames taken under the two-line rules
    output logic                   port_sequence_o,
    output logic                   port_early_o,
    output logic [NumberWidth-1:0] port_number_o,
    output logic                   port_end_o,
    output logic                   port_end_good_o,

    // Frame of this line in the merged stream
    input logic preempt_i,
    input logic judged_i,
    input logic judged_bad_i,
    input logic play_start_i,

    // Waiting copies with a number, and those already received
    output logic [Frames-1:0]                   received_check_o,
    output logic [Frames-1:0][ChannelWidth-1:0] received_channel_o,
    output logic [Frames-1:0][ NumberWidth-1:0] received_number_o,
    input  logic [Frames-1:0]                   received_drop_i,

    // Held frames with a number that are not known to have ended errored, for the lead
    output logic [Frames-1:0] held_open_o,

    // Any frame waiting, and whether the oldest one can be played
    output logic waiting_o,
    output logic wait_valid_o,

    // Played beat from the buffer, with what the merge needs of its frame
    output beat_t                          play_beat_o,
    output beat_end_t                      play_end_o,
    output gcfg_t                          play_gcfg_o,
    output logic                           play_sequence_o,
    output logic      [   NumberWidth-1:0] play_number_o,
    output logic      [    StampWidth-1:0] play_sequence_stamp_o,
    output logic      [TimestampWidth-1:0] play_timestamp_o,
    output logic                           play_errored_o,
    output logic                           play_cut_o,
    output logic                           play_drop_o,
    output logic                           play_abort_o,
    output logic                           play_preempted_o,

    // Beat at the port is the last one that a frame in the merged stream can carry
    output logic port_limit_o,

    // Status and events
    output logic ingress_taken_o,
    output logic down_o,
    output logic down_event_o
);

  localparam int unsigned Depth = CFG.line_buffer_beats;
  localparam int unsigned AddressWidth = kw_idx_w(Depth);
  localparam int unsigned EntryWidth = kw_idx_w(Frames);
  localparam int unsigned FillWidth = AddressWidth + 1;
  localparam int unsigned LongestFrame = 96;
  localparam int unsigned FrameBeats = (LongestFrame < Depth) ? LongestFrame : Depth;

  typedef logic [AddressWidth-1:0] address_t;
  typedef logic [FillWidth-1:0] fill_t;
  typedef logic [IndexWidth-1:0] index_t;

  // Beat as kept in the buffer
  typedef struct packed {
    logic [DataWidth-1:0]    data;
    logic                    last;
    logic                    start;
    logic [3:0]              start_position;
    logic                    verdict;
    logic [ChannelWidth-1:0] channel;
    logic                    finish;
    logic [4:0]              finish_position;
  } stored_beat_t;

  // Framing fields of a frame, as kw_msgsplit and kw_extract read them
  typedef struct packed {
    logic [7:0]  header_length;
    logic [3:0]  length_offset;
    logic        length_wide;
    logic        length_big_endian;
    logic [15:0] length_adjust;
    logic [3:0]  type_offset;
  } framing_t;

  if (Frames != (1 << EntryWidth) || Depth != (1 << AddressWidth)) begin : g_size_check
    $fatal(1, "kw_arbiter_line: buffer sizes %0d and %0d must be powers of two", Depth, Frames);
  end

  logic port_first;
  logic port_last;

  assign port_first = beat_i.valid && beat_i.first;
  assign port_last  = beat_i.valid && beat_i.last;

  // Sequence number at the port
  logic                   sequence_beat;
  logic                   sequence_early;
  logic                   sequence_passed;
  logic [NumberWidth-1:0] sequence_number;

  kw_arbiter_sequence u_sequence (
      .clk             (clk),
      .rst_n           (rst_n),
      .valid_i         (beat_i.valid),
      .first_i         (beat_i.first),
      .data_i          (beat_i.data),
      .start_i         (beat_i.start),
      .start_position_i(beat_i.start_position),
      .offset_i        (sequence_offset_i),
      .wide_i          (sequence_wide_i),
      .big_endian_i    (sequence_big_endian_i),
      .number_o        (sequence_number),
      .sequence_o      (sequence_beat),
      .early_o         (sequence_early),
      .passed_o        (sequence_passed)
  );

  // Frame places
  logic     [    Frames-1:0]                     held_q;
  logic     [    Frames-1:0]                     stream_q;
  logic     [    Frames-1:0]                     errored_q;
  logic     [    Frames-1:0]                     numbered_q;
  logic     [    Frames-1:0]                     overlong_q;
  logic     [    Frames-1:0]                     unnumbered_q;
  logic     [    Frames-1:0]                     preempted_q;
  logic     [    Frames-1:0][        Frames-1:0] older_q;
  fill_t    [    Frames-1:0]                     start_q;
  index_t   [    Frames-1:0]                     written_q;
  index_t   [    Frames-1:0]                     sequence_index_q;
  logic     [    Frames-1:0][   NumberWidth-1:0] number_q;
  logic     [    Frames-1:0][  ChannelWidth-1:0] channel_q;
  logic     [    Frames-1:0][    StampWidth-1:0] sequence_stamp_q;
  logic     [    Frames-1:0][TimestampWidth-1:0] timestamp_q;
  framing_t [    Frames-1:0]                     framing_q;

  logic     [EntryWidth-1:0]                     free_entry_q;
  fill_t                                         write_pointer_q;

  // Frame at the port
  logic                                          port_taken_q;
  logic                                          port_dual_q;
  logic                                          port_entry_valid_q;
  logic                                          port_held_q;
  logic     [EntryWidth-1:0]                     port_entry_q;
  index_t                                        port_index_q;
  logic                                          sample_frame_q;
  logic                                          end_dual_q;
  logic     [EntryWidth-1:0]                     end_entry_q;
  logic                                          end_entry_valid_q;

  logic                                          port_taken;
  logic                                          port_dual;
  logic                                          allocate;

  assign port_taken = port_first ? enable_i : port_taken_q;
  assign port_dual  = port_first ? enable_i && dual_i : port_dual_q;
  assign allocate   = port_first && !port_last && enable_i && dual_i && space_ok_o;

  // Write the beats of a frame taken under the two-line rules
  logic                  port_entry_valid;
  logic [EntryWidth-1:0] port_entry;
  logic                  write;
  logic                  overlong;

  assign port_entry_valid = allocate || (!port_first && port_entry_valid_q &&
                                         held_q[port_entry_q] && !overlong_q[port_entry_q]);

  // Follow the held frame at the port to its last beat, past the longest size too, because its
  // end still releases it or takes it out of the stream
  logic port_held;

  assign port_held = allocate || (!port_first && port_held_q && held_q[port_entry_q]);
  assign port_entry = allocate ? free_entry_q : port_entry_q;
  assign write = beat_i.valid && port_entry_valid &&
      (allocate || written_q[port_entry] < index_t'(FrameBeats));
  assign overlong = beat_i.valid && !port_first && port_entry_valid_q &&
      held_q[port_entry_q] && !overlong_q[port_entry_q] &&
      written_q[port_entry_q] == index_t'(FrameBeats);

  stored_beat_t write_beat;

  assign write_beat.data = beat_i.data;
  assign write_beat.last = beat_i.last;
  assign write_beat.start = beat_i.start;
  assign write_beat.start_position = beat_i.start_position;
  assign write_beat.verdict = beat_i.verdict;
  assign write_beat.channel = beat_i.channel;
  assign write_beat.finish = beat_end_i.finish;
  assign write_beat.finish_position = beat_end_i.finish_position;

  // Frame events at the port
  logic port_no_number;
  logic port_no_channel;
  logic port_error;

  assign port_no_number = port_last && !sequence_passed && !sequence_beat;
  assign port_no_channel = sequence_beat && !beat_i.verdict;
  assign port_error = frame_i.finish && frame_i.fcs_error && end_entry_valid_q;

  // Player state
  logic                          play_q;
  logic         [EntryWidth-1:0] play_entry_q;
  logic                          play_preempted_q;
  index_t                        play_count_q;
  address_t                      read_address_q;
  logic                          out_valid_q;
  index_t                        out_index_q;
  stored_beat_t                  read_beat;

  // Pick the oldest waiting frame that can still be played, in arrival order. A frame that is
  // errored, already received, without a channel, past the longest size or of a disabled line is
  // released at the next edge at the latest, so it is passed over. Its place can be allocated
  // again after that edge, so a play started from it would read another frame. A frame that was
  // preempted before is played only from the cycle in which its number is checked for an earlier
  // copy, so that a copy whose twin was accepted is dropped there instead of played.
  logic         [    Frames-1:0] playable;
  logic         [    Frames-1:0] play_first;
  logic                          wait_valid;
  logic         [EntryWidth-1:0] wait_entry;

  for (genvar k = 0; k < Frames; k++) begin : g_playable
    assign playable[k] = enable_i && held_q[k] && !stream_q[k] && !errored_q[k] &&
        (!preempted_q[k] || numbered_q[k]) &&
        !(port_error && end_entry_q == EntryWidth'(k)) &&
        !received_drop_i[k] &&
        !(overlong && port_entry_q == EntryWidth'(k)) &&
        !(port_held_q && port_entry_q == EntryWidth'(k) && (port_no_number || port_no_channel));
    assign play_first[k] = playable[k] && !(|(playable & older_q[k]));
  end

  always_comb begin
    wait_entry = '0;
    for (int k = 0; k < Frames; k++) begin
      if (play_first[k]) wait_entry = wait_entry | EntryWidth'(k);
    end
  end

  assign wait_valid = |playable;
  assign wait_valid_o = wait_valid;

  // A frame dropped at the next edge still waits in this cycle, so a first beat of the line
  // behind it waits too
  assign waiting_o = enable_i && |(held_q & ~stream_q);

  // Read the next beat of the played frame once it is written
  logic     read;
  address_t read_address;
  logic     play_last_out;
  logic     play_end;
  logic     play_drop;

  // A played frame found to have no channel leaves the stream at once
  assign play_drop = play_q && port_held_q && port_entry_q == play_entry_q &&
      (port_no_number || port_no_channel);

  // Drop a play whose first beat is due in the cycle of the frame's 97th beat at the port. The
  // play was started a cycle before, when that beat could not be known yet.
  logic abort_armed_q;
  logic play_abort;

  assign play_abort = abort_armed_q && beat_i.valid;

  assign read = play_start_i || (play_q && !preempt_i && !play_end &&
                                 play_count_q < written_q[play_entry_q]);
  assign read_address = play_start_i ? start_q[wait_entry][AddressWidth-1:0] : read_address_q;
  assign play_last_out = out_valid_q && (read_beat.last || out_index_q == index_t'(FrameBeats - 1));
  assign play_end = play_last_out || (judged_i && judged_bad_i) || play_drop || play_abort;

  kw_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH($bits(stored_beat_t))
  ) u_buffer (
      .clk            (clk),
      .rst_n          (rst_n),
      .read_enable_i  (read),
      .read_address_i (read_address),
      .read_data_o    (read_beat),
      .write_enable_i (write),
      .write_address_i(write_pointer_q[AddressWidth-1:0]),
      .write_data_i   (write_beat)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      play_q           <= 1'b0;
      play_entry_q     <= '0;
      play_preempted_q <= 1'b0;
      play_count_q     <= '0;
      read_address_q   <= '0;
      out_valid_q      <= 1'b0;
      out_index_q      <= '0;
      abort_armed_q    <= 1'b0;
    end else begin
      // Arm when the frame at the port has its 96th beat written and goes on
      abort_armed_q <= play_start_i && port_entry_valid && port_entry == wait_entry &&
          !port_last && written_q[wait_entry] + index_t'(write) == index_t'(FrameBeats);
      out_valid_q <= read && !preempt_i && !play_end;
      if (read) begin
        out_index_q    <= play_start_i ? '0 : play_count_q;
        read_address_q <= read_address + 1'b1;
        play_count_q   <= play_start_i ? index_t'(1) : play_count_q + 1'b1;
      end
      if (play_start_i) begin
        play_q           <= 1'b1;
        play_entry_q     <= wait_entry;
        play_preempted_q <= preempted_q[wait_entry];
      end else if (preempt_i || (play_q && play_end)) begin
        play_q <= 1'b0;
      end
    end
  end

  // Played beat and its frame
  assign play_beat_o.valid = out_valid_q && play_q && !play_abort;
  assign play_beat_o.data = read_beat.data;
  assign play_beat_o.first = out_index_q == '0;
  assign play_beat_o.last = read_beat.last;
  assign play_beat_o.start = play_beat_o.valid && read_beat.start;
  assign play_beat_o.start_position = read_beat.start_position;
  assign play_beat_o.verdict = read_beat.verdict;
  assign play_beat_o.channel = read_beat.channel;
  assign play_beat_o.tag = '0;
  assign play_end_o.finish = play_beat_o.valid && read_beat.finish;
  assign play_end_o.finish_position = read_beat.finish_position;

  always_comb begin
    play_gcfg_o                   = gcfg_i;
    play_gcfg_o.header_length     = framing_q[play_entry_q].header_length;
    play_gcfg_o.length_offset     = framing_q[play_entry_q].length_offset;
    play_gcfg_o.length_wide       = framing_q[play_entry_q].length_wide;
    play_gcfg_o.length_big_endian = framing_q[play_entry_q].length_big_endian;
    play_gcfg_o.length_adjust     = framing_q[play_entry_q].length_adjust;
    play_gcfg_o.type_offset       = framing_q[play_entry_q].type_offset;
  end

  assign play_sequence_o = play_beat_o.valid && numbered_q[play_entry_q] &&
      out_index_q == sequence_index_q[play_entry_q];
  assign play_number_o = number_q[play_entry_q];
  assign play_sequence_stamp_o = sequence_stamp_q[play_entry_q];
  assign play_timestamp_o = timestamp_q[play_entry_q];
  assign play_errored_o = errored_q[play_entry_q];
  assign play_cut_o = play_last_out && !read_beat.last;
  assign play_drop_o = play_drop;
  assign play_abort_o = play_abort;
  assign play_preempted_o = play_preempted_q;
  assign port_limit_o = !port_first && port_index_q == index_t'(FrameBeats - 1);

  // Waiting copies with a channel and number. A copy whose FCS error shows in this cycle goes
  // without a count at the next edge. A holder preempted in this cycle waits from this edge, so
  // it is checked too and can be dropped at the next edge. Its errored last beat at the port in
  // this cycle shows only in the next, so the drop is counted.
  for (genvar k = 0; k < Frames; k++) begin : g_received
    assign received_check_o[k] = held_q[k] && (!stream_q[k] || preempt_i) && numbered_q[k] &&
        !errored_q[k] && !(port_error && end_entry_q == EntryWidth'(k));
  end

  assign received_channel_o = channel_q;
  assign received_number_o  = number_q;

  for (genvar k = 0; k < Frames; k++) begin : g_held_open
    assign held_open_o[k] = held_q[k] && numbered_q[k] && !errored_q[k] &&
        !(port_error && end_entry_q == EntryWidth'(k));
  end

  // Frames dropped for want of room, and two-line frames at their first beat past the longest
  // size. A frame counts there whether it waits, plays or passes through, even when it has already
  // left the buffer after its verdict.
  logic port_measured_q;
  logic port_overlong;

  assign port_overlong = beat_i.valid && !port_first && port_measured_q &&
      port_index_q == index_t'(FrameBeats) && !port_no_channel;
  assign overflow_o = (port_first && !port_last && enable_i && dual_i && !space_ok_o) ||
      port_overlong;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_measured_q <= 1'b0;
    end else if (beat_i.valid) begin
      if (port_first) port_measured_q <= !port_last && enable_i && dual_i && space_ok_o;
      else port_measured_q <= port_measured_q && !beat_i.last && !port_overlong && !port_no_channel;
    end
  end

  // Frame events at the port

  assign port_sequence_o = sequence_beat && beat_i.verdict && port_dual;
  assign port_early_o = sequence_early;
  assign port_number_o = sequence_number;
  assign port_end_o = frame_i.finish && end_dual_q;
  assign port_end_good_o = !frame_i.fcs_error;

  // Release of places
  logic [Frames-1:0] release_entry;

  for (genvar k = 0; k < Frames; k++) begin : g_release
    logic port_frame;
    logic end_frame;
    logic played;
    logic waiting;
    logic passing;
    logic unnumbered;
    logic errored;

    assign port_frame = port_held_q && port_entry_q == EntryWidth'(k);
    assign end_frame = end_entry_valid_q && end_entry_q == EntryWidth'(k);
    assign played = play_q && play_entry_q == EntryWidth'(k);
    assign waiting = held_q[k] && !stream_q[k];
    assign passing = held_q[k] && stream_q[k] && !played;
    assign unnumbered = unnumbered_q[k] || (port_frame && (port_no_number || port_no_channel));
    assign errored = errored_q[k] || (end_frame && port_error);

    always_comb begin
      release_entry[k] = 1'b0;
      // A frame preempted in the cycle of its last beat at the port stays held to be played
      if (passing && !preempt_i && (judged_i || (port_frame && port_last))) release_entry[k] = 1'b1;
      if (passing && preempt_i && (unnumbered || errored || overlong_q[k])) release_entry[k] = 1'b1;
      if (played && play_end && !preempt_i) release_entry[k] = 1'b1;
      if (played && preempt_i && (unnumbered || errored || overlong_q[k])) release_entry[k] = 1'b1;
      if (waiting && port_frame && (port_no_number || port_no_channel)) release_entry[k] = 1'b1;
      if (waiting && end_frame && port_error) release_entry[k] = 1'b1;
      if (waiting && port_frame && overlong) release_entry[k] = 1'b1;
      if (waiting && !enable_i) release_entry[k] = 1'b1;
      if (held_q[k] && (!stream_q[k] || preempt_i) && received_drop_i[k]) release_entry[k] = 1'b1;
    end
  end

  // Update the places
  for (genvar k = 0; k < Frames; k++) begin : g_entry
    logic allocated;
    logic port_frame;
    logic port_owner;

    assign allocated  = allocate && free_entry_q == EntryWidth'(k);
    assign port_frame = port_entry_valid && port_entry == EntryWidth'(k);
    assign port_owner = port_held && port_entry == EntryWidth'(k);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[k]           <= 1'b0;
        stream_q[k]         <= 1'b0;
        errored_q[k]        <= 1'b0;
        numbered_q[k]       <= 1'b0;
        overlong_q[k]       <= 1'b0;
        unnumbered_q[k]     <= 1'b0;
        preempted_q[k]      <= 1'b0;
        start_q[k]          <= '0;
        written_q[k]        <= '0;
        sequence_index_q[k] <= '0;
        number_q[k]         <= '0;
        channel_q[k]        <= '0;
        sequence_stamp_q[k] <= '0;
      end else if (allocated) begin
        held_q[k]       <= 1'b1;
        stream_q[k]     <= take_i;
        errored_q[k]    <= 1'b0;
        numbered_q[k]   <= 1'b0;
        overlong_q[k]   <= 1'b0;
        unnumbered_q[k] <= 1'b0;
        preempted_q[k]  <= 1'b0;
        start_q[k]      <= write_pointer_q;
        written_q[k]    <= index_t'(1);
      end else begin
        if (release_entry[k]) held_q[k] <= 1'b0;
        if (preempt_i) stream_q[k] <= 1'b0;
        if (preempt_i && held_q[k] && stream_q[k]) preempted_q[k] <= 1'b1;
        if (play_start_i && wait_entry == EntryWidth'(k)) stream_q[k] <= 1'b1;
        if (port_frame && write) written_q[k] <= written_q[k] + 1'b1;
        if (port_frame && overlong) overlong_q[k] <= 1'b1;
        if (port_owner && (port_no_number || port_no_channel)) unnumbered_q[k] <= 1'b1;
        if (end_entry_valid_q && end_entry_q == EntryWidth'(k) && port_error) begin
          errored_q[k] <= 1'b1;
        end
        if (port_frame && sequence_beat && beat_i.verdict) begin
          numbered_q[k]       <= 1'b1;
          sequence_index_q[k] <= port_index_q;
          number_q[k]         <= sequence_number;
          channel_q[k]        <= beat_i.channel;
          sequence_stamp_q[k] <= stamp_i;
        end
      end
    end

    // Frame fields that kw_ingress registers with the first beat
    always_ff @(posedge clk) begin
      if (sample_frame_q && port_entry_valid_q && port_entry_q == EntryWidth'(k)) begin
        timestamp_q[k]                 <= frame_i.timestamp;
        framing_q[k].header_length     <= gcfg_i.header_length;
        framing_q[k].length_offset     <= gcfg_i.length_offset;
        framing_q[k].length_wide       <= gcfg_i.length_wide;
        framing_q[k].length_big_endian <= gcfg_i.length_big_endian;
        framing_q[k].length_adjust     <= gcfg_i.length_adjust;
        framing_q[k].type_offset       <= gcfg_i.type_offset;
      end
    end
  end

  // Track the frame at the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_taken_q       <= 1'b0;
      port_dual_q        <= 1'b0;
      port_entry_valid_q <= 1'b0;
      port_held_q        <= 1'b0;
      port_entry_q       <= '0;
      port_index_q       <= '0;
      sample_frame_q     <= 1'b0;
      end_dual_q         <= 1'b0;
      end_entry_q        <= '0;
      end_entry_valid_q  <= 1'b0;
    end else begin
      sample_frame_q <= allocate;
      if (beat_i.valid) begin
        port_taken_q <= port_taken && !beat_i.last;
        port_dual_q <= port_dual && !beat_i.last;
        port_entry_valid_q <= port_entry_valid && !beat_i.last && !release_entry[port_entry];
        port_held_q <= port_held && !beat_i.last && !release_entry[port_entry];
        port_entry_q <= port_entry;
        port_index_q       <= port_first ? index_t'(1) :
            (port_index_q == '1 ? port_index_q : port_index_q + 1'b1);
      end else if (release_entry[port_entry_q]) begin
        port_entry_valid_q <= 1'b0;
        port_held_q        <= 1'b0;
      end
      end_dual_q        <= port_last && port_dual;
      end_entry_valid_q <= port_last && port_entry_valid && !release_entry[port_entry];
      if (port_last) end_entry_q <= port_entry;
    end
  end

  // Arrival order of the places. A place allocated now is younger than every other place.
  for (genvar k = 0; k < Frames; k++) begin : g_order
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        older_q[k] <= '0;
      end else if (allocate) begin
        if (free_entry_q == EntryWidth'(k)) older_q[k] <= ~(Frames'(1) << k);
        else older_q[k][free_entry_q] <= 1'b0;
      end
    end
  end

  // Oldest held frame, where the used beats of the buffer begin
  logic  [Frames-1:0] oldest;
  fill_t              head_start;

  for (genvar k = 0; k < Frames; k++) begin : g_oldest
    assign oldest[k] = held_q[k] && !(|(held_q & older_q[k]));
  end

  always_comb begin
    head_start = |held_q ? '0 : write_pointer_q;
    for (int k = 0; k < Frames; k++) begin
      if (oldest[k]) head_start = head_start | start_q[k];
    end
  end

  // Room for one more frame of the longest size, and the place it will take. Both read the
  // registered places, so a place released at an edge is offered to a first beat two edges later.
  fill_t                  write_pointer_next;
  fill_t                  used_beats;
  fill_t                  room_beats;
  logic  [    Frames-1:0] allocated_place;
  logic  [    Frames-1:0] free_places;
  logic  [EntryWidth-1:0] free_next;
  logic                   room_next;

  assign write_pointer_next = write_pointer_q + fill_t'(write);
  assign used_beats = write_pointer_q - head_start;
  assign room_beats = fill_t'(Depth) - used_beats;
  assign allocated_place = allocate ? Frames'(1) << free_entry_q : '0;
  assign free_places = ~held_q & ~allocated_place;

  always_comb begin
    free_next = '0;
    for (int k = Frames - 1; k >= 0; k--) begin
      if (free_places[k]) free_next = EntryWidth'(k);
    end
  end

  // Count the beat written and the place allocated in this cycle too, because the room is read by
  // the first beat of the next cycle. Without them a first beat right after the last written beat
  // of another frame could overrun the oldest held frame by one beat. Both only steer the final
  // select, so the compares stay on registered state.
  assign room_next = (write ? room_beats > fill_t'(FrameBeats) :
                              room_beats >= fill_t'(FrameBeats)) && |free_places;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_entry_q    <= '0;
      write_pointer_q <= '0;
      space_ok_o      <= 1'b1;
    end else begin
      free_entry_q    <= free_next;
      write_pointer_q <= write_pointer_next;
      space_ok_o      <= room_next;
    end
  end

  // Count the frame end for kw_ingress counters when the frame was taken. The arbiter registers
  // this once more, so it lines up with kw_ingress count_o two cycles after the last beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ingress_taken_o <= 1'b0;
    else ingress_taken_o <= port_last && port_taken;
  end

  // Idle timer. The count runs with a zero limit too and saturates, so that a limit written
  // later is compared with the true idle time.
  logic [31:0] idle_q;
  logic [31:0] idle_next;

  assign idle_next = (idle_q == '1) ? idle_q : idle_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q       <= '0;
      down_o       <= 1'b0;
      down_event_o <= 1'b0;
    end else begin
      down_event_o <= 1'b0;
      if (!enable_i || port_first) begin
        idle_q <= '0;
        down_o <= 1'b0;
      end else begin
        idle_q <= idle_next;
        if (idle_limit_i != '0 && !down_o && idle_next >= idle_limit_i) begin
          down_o       <= 1'b1;
          down_event_o <= 1'b1;
        end
      end
    end
  end

  // Fields of the line that the buffer does not need
  logic unused_fields;
  assign unused_fields = ^{beat_i.tag, frame_i.start, frame_i.tag};

  // Assertions
  property p_down_at_limit;
    @(posedge clk) disable iff (!rst_n) !$past(
        down_o
    ) && down_o |-> $past(
        idle_limit_i
    ) != '0 && idle_q >= $past(
        idle_limit_i
    );
  endproperty
  a_down_at_limit :
  assert property (p_down_at_limit);

  property p_ring_bounded;
    @(posedge clk) disable iff (!rst_n) used_beats <= fill_t'(Depth);
  endproperty
  a_ring_bounded :
  assert property (p_ring_bounded);

  // A place is allocated only when it is free, with room for the longest frame
  property p_allocate_free;
    @(posedge clk) disable iff (!rst_n) allocate |->
        !held_q[free_entry_q] && room_beats >= fill_t'(FrameBeats);
  endproperty
  a_allocate_free :
  assert property (p_allocate_free);

  // A write never lands on a beat of the oldest held frame
  property p_write_outside_held;
    @(posedge clk) disable iff (!rst_n) write && |held_q |-> used_beats < fill_t'(Depth);
  endproperty
  a_write_outside_held :
  assert property (p_write_outside_held);

  property p_write_inside_frame;
    @(posedge clk) disable iff (!rst_n) write |-> written_q[port_entry] < index_t'(FrameBeats) ||
        allocate;
  endproperty
  a_write_inside_frame :
  assert property (p_write_inside_frame);

  property p_read_written;
    @(posedge clk) disable iff (!rst_n) read && !play_start_i |->
        play_count_q < written_q[play_entry_q] && held_q[play_entry_q];
  endproperty
  a_read_written :
  assert property (p_read_written);

  property p_start_when_waiting;
    @(posedge clk) disable iff (!rst_n) play_start_i |-> wait_valid && !play_q;
  endproperty
  a_start_when_waiting :
  assert property (p_start_when_waiting);

  property p_start_kept;
    @(posedge clk) disable iff (!rst_n) play_start_i |-> !release_entry[wait_entry];
  endproperty
  a_start_kept :
  assert property (p_start_kept);

  property p_playable_waits;
    @(posedge clk) disable iff (!rst_n) wait_valid |-> waiting_o;
  endproperty
  a_playable_waits :
  assert property (p_playable_waits);

  property p_one_in_stream;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        held_q & stream_q
    );
  endproperty
  a_one_in_stream :
  assert property (p_one_in_stream);

  property p_received_drop_waiting;
    @(posedge clk) disable iff (!rst_n) (received_drop_i & ~received_check_o) == '0;
  endproperty
  a_received_drop_waiting :
  assert property (p_received_drop_waiting);

  property p_release_held;
    @(posedge clk) disable iff (!rst_n) (release_entry & ~held_q) == '0;
  endproperty
  a_release_held :
  assert property (p_release_held);

  // Held places are in a strict order, and the oldest of them begins the used beats
  for (genvar i = 0; i < Frames; i++) begin : g_order_check
    property p_oldest_first;
      @(posedge clk) disable iff (!rst_n)
        held_q[i] |-> !older_q[i][i] && fill_t'(start_q[i] - head_start) <= used_beats;
    endproperty
    a_oldest_first :
    assert property (p_oldest_first);

    for (genvar j = i + 1; j < Frames; j++) begin : g_pair
      property p_age_order;
        @(posedge clk) disable iff (!rst_n)
          held_q[i] && held_q[j] |-> older_q[i][j] != older_q[j][i];
      endproperty
      a_age_order :
      assert property (p_age_order);
    end

    // A place released at an edge is free in the room answer for a first beat two edges later
    property p_free_after_release;
      @(posedge clk) disable iff (!rst_n) release_entry[i] |=> free_places[i];
    endproperty
    a_free_after_release :
    assert property (p_free_after_release);

    // A frame leaves the stream by preemption at most once
    property p_preempted_once;
      @(posedge clk) disable iff (!rst_n) preempt_i && held_q[i] && stream_q[i] |-> !preempted_q[i];
    endproperty
    a_preempted_once :
    assert property (p_preempted_once);
  end

  property p_one_oldest;
    @(posedge clk) disable iff (!rst_n) |held_q |-> $onehot(
        oldest
    );
  endproperty
  a_one_oldest :
  assert property (p_one_oldest);

  property p_play_in_order;
    @(posedge clk) disable iff (!rst_n) wait_valid |-> $onehot(
        play_first
    );
  endproperty
  a_play_in_order :
  assert property (p_play_in_order);

  property p_play_preempted;
    @(posedge clk) disable iff (!rst_n) play_q |-> play_preempted_q == preempted_q[play_entry_q];
  endproperty
  a_play_preempted :
  assert property (p_play_preempted);

  // A frame preempted before starts its play only once its number has been checked
  property p_preempted_play_numbered;
    @(posedge clk) disable iff (!rst_n) play_start_i && preempted_q[wait_entry] |-> numbered_q[wait_entry] &&
        received_check_o[wait_entry];
  endproperty
  a_preempted_play_numbered :
  assert property (p_preempted_play_numbered);

endmodule
