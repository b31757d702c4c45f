// Line arbiter proof harness

module kw_fv_arbiter
  import kw_pkg::*;
(
    clk,
    rst_n,
    gcfg_a,
    beat_a,
    beat_end_a,
    frame_a,
    gcfg_b,
    beat_b,
    beat_end_b,
    frame_b,
    acfg
);

`ifdef KW_FV_QUEUE
  // Give each line buffer 128 beats. A frame is taken only with room for its longest size of 96
  // beats, so the buffer of 32 beats at the proof build holds one frame at a time, and 128 is the
  // smallest power of two with room for a second frame behind a waiting one.
  function automatic kw_cfg_t queue_build();
    kw_cfg_t build;
    build = KW_CFG_FORMAL;
    build.line_buffer_beats = 128;
    return build;
  endfunction

  localparam kw_cfg_t CFG = queue_build();
`else
  localparam kw_cfg_t CFG = KW_CFG_FORMAL;
`endif

  `include "kw_types.svh"

  input logic clk;
  input logic rst_n;

  // Both lines as their kw_ingress presents them
  input gcfg_t gcfg_a;
  input beat_t beat_a;
  input beat_end_t beat_end_a;
  input frame_t frame_a;
  input gcfg_t gcfg_b;
  input beat_t beat_b;
  input beat_end_t beat_end_b;
  input frame_t frame_b;

  // Settings from kw_csr, free at every edge
  input acfg_t acfg;

  localparam int unsigned NumberWidth = 32;
  localparam int unsigned Frames = CFG.line_buffer_frames;
  localparam int unsigned EntryWidth = kw_idx_w(Frames);
  localparam int unsigned IndexWidth = 7;
  localparam int unsigned RelativeWidth = 10;
  localparam int unsigned FrameCountWidth = 3;
  localparam int unsigned FrameBeats = CFG.line_buffer_beats < 96 ? CFG.line_buffer_beats : 96;
  localparam int unsigned Depth = CFG.line_buffer_beats;
  localparam int unsigned AddressWidth = kw_idx_w(Depth);
  localparam int unsigned FillWidth = AddressWidth + 1;

  typedef logic signed [RelativeWidth-1:0] relative_t;
  typedef logic [FrameCountWidth-1:0] frame_count_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [AddressWidth-1:0] address_t;
  typedef logic [FillWidth-1:0] fill_t;

  kw_fv_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  gcfg_t        merged_gcfg;
  beat_t        merged_beat;
  beat_end_t    merged_end;
  frame_t       merged_frame;
  arb_status_t  status;
  cnt_arbiter_t count;

  kw_arbiter #(
      .CFG          (CFG),
      .gcfg_t       (gcfg_t),
      .beat_t       (beat_t),
      .beat_end_t   (beat_end_t),
      .frame_t      (frame_t),
      .acfg_t       (acfg_t),
      .arb_status_t (arb_status_t),
      .cnt_arbiter_t(cnt_arbiter_t)
  ) u_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .gcfg_a_i    (gcfg_a),
      .beat_a_i    (beat_a),
      .beat_end_a_i(beat_end_a),
      .frame_a_i   (frame_a),
      .gcfg_b_i    (gcfg_b),
      .beat_b_i    (beat_b),
      .beat_end_b_i(beat_end_b),
      .frame_b_i   (frame_b),
      .acfg_i      (acfg),
      .gcfg_o      (merged_gcfg),
      .beat_o      (merged_beat),
      .beat_end_o  (merged_end),
      .frame_o     (merged_frame),
      .status_o    (status),
      .count_o     (count)
  );

  // Line inputs by index
  beat_t     [Lines-1:0] line_beat;
  beat_end_t [Lines-1:0] line_end;
  frame_t    [Lines-1:0] line_frame;

  assign line_beat  = {beat_b, beat_a};
  assign line_end   = {beat_end_b, beat_end_a};
  assign line_frame = {frame_b, frame_a};

  // Restrict each line to what kw_ingress can present. Every assumption below is a property of
  // kw_ingress: its first beat flag, payload start, verdict, channel, payload end and frame status.
  logic [Lines-1:0]      in_frame;
  logic [Lines-1:0][1:0] beats;
  logic [Lines-1:0]      started;

  for (genvar l = 0; l < Lines; l++) begin : g_line
    beat_t                            beat;
    beat_end_t                        beat_end;
    frame_t                           frame;
    logic                             in_frame_q;
    logic      [                 1:0] beats_q;
    logic                             started_q;
    logic                             settled_q;
    logic                             finished_q;
    logic                             verdict_q;
    logic      [FilterIndexWidth-1:0] channel_q;
    logic                             first_q;
    logic                             last_q;

    assign beat = line_beat[l];
    assign beat_end = line_end[l];
    assign frame = line_frame[l];
    assign in_frame[l] = in_frame_q;
    assign beats[l] = beats_q;
    assign started[l] = started_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_frame_q <= 1'b0;
        beats_q    <= '0;
        started_q  <= 1'b0;
        settled_q  <= 1'b0;
        finished_q <= 1'b0;
        verdict_q  <= 1'b0;
        channel_q  <= '0;
        first_q    <= 1'b0;
        last_q     <= 1'b0;
      end else begin
        first_q <= beat.valid && beat.first;
        last_q  <= beat.valid && beat.last;
        if (beat.valid) begin
          in_frame_q <= !beat.last;
          if (beat.first) begin
            beats_q    <= 2'd1;
            started_q  <= beat.start;
            settled_q  <= 1'b0;
            finished_q <= beat_end.finish;
          end else begin
            beats_q    <= beats_q == 2'd2 ? beats_q : beats_q + 1'b1;
            started_q  <= started_q || beat.start;
            settled_q  <= settled_q || started_q;
            finished_q <= finished_q || beat_end.finish;
          end
          if (started_q && !settled_q) begin
            verdict_q <= beat.verdict;
            channel_q <= beat.channel;
          end
        end
      end
    end

    // The first beat flag is high exactly outside a frame, as first_q in kw_ingress
    kw_fv_assume assume_first (
        .clk   (clk),
        .enable(rst_n),
        .holds (beat.first == !in_frame_q)
    );

    // The payload starts once per frame, in a valid beat, at beat 2 or later (byte 42 at least)
    kw_fv_assume assume_start (
        .clk   (clk),
        .enable(rst_n),
        .holds (!beat.start || (beat.valid && in_frame_q && beats_q == 2'd2 && !started_q))
    );

    // The verdict and channel are final from the beat after the payload start to the last beat
    kw_fv_assume assume_verdict (
        .clk(clk),
        .enable(rst_n),
        .holds (!(beat.valid && settled_q) || (beat.verdict == verdict_q &&
                                                beat.channel == channel_q))
    );

    // The channel is a filter entry
    kw_fv_assume assume_channel (
        .clk   (clk),
        .enable(rst_n),
        .holds (32'(beat.channel) < CFG.filters)
    );

    // The payload ends once, from its start beat on, and at the last beat at the latest
    logic live;

    assign live = beat.start || (started_q && !finished_q && !beat.first);

    kw_fv_assume assume_finish (
        .clk   (clk),
        .enable(rst_n),
        .holds (beat_end.finish ? beat.valid && live : !(beat.valid && beat.last && live))
    );

    // Frame status follows the first and last beats by one cycle, with the FCS flag on its finish
    kw_fv_assume assume_frame_status (
        .clk(clk),
        .enable(rst_n),
        .holds (frame.start == first_q && frame.finish == last_q &&
                (!frame.fcs_error || frame.finish))
    );
  end

  // The cut points of arbiter.sby free the verdicts of kw_arbiter_window. Every judged sequence
  // beat still gets exactly one verdict, which the window proof asserts as window_one_verdict.
  logic [2:0] verdict;

  assign verdict = {u_arbiter.verdict_new, u_arbiter.verdict_duplicate, u_arbiter.verdict_stale};

  kw_fv_assume assume_one_verdict (
      .clk   (clk),
      .enable(rst_n),
      .holds ((verdict & (verdict - 1'b1)) == '0 && u_arbiter.judge == (verdict != '0))
  );

  // Arbiter and line unit state that the properties read
  logic                                              holder;
  logic                                              holder_line;
  logic                                              holder_play;
  logic                                              holder_single;
  logic                                              holder_judged;
  logic                                              holder_merged;
  logic                                              merged_line;
  logic                                              merged_play;
  logic      [Lines-1:0]                             take;
  logic      [Lines-1:0]                             play_start;
  logic      [Lines-1:0]                             allocate;
  logic      [Lines-1:0][EntryWidth-1:0]             place;
  logic      [Lines-1:0]                             space_ok;
  logic      [Lines-1:0][    Frames-1:0]             held;
  logic      [Lines-1:0][    Frames-1:0]             stream;
  logic      [Lines-1:0][    Frames-1:0]             preempted;
  logic      [Lines-1:0][    Frames-1:0]             released;
  logic      [Lines-1:0][    Frames-1:0][Frames-1:0] older;
  index_t    [Lines-1:0][    Frames-1:0]             written;
  logic      [Lines-1:0][    Frames-1:0]             numbered;
  logic      [Lines-1:0][    Frames-1:0]             unnumbered;
  logic      [Lines-1:0][    Frames-1:0]             overlong;
  logic      [Lines-1:0][    Frames-1:0]             errored;
  index_t    [Lines-1:0][    Frames-1:0]             sequence_index;
  logic      [Lines-1:0]                             port_entry_valid;
  logic      [Lines-1:0][EntryWidth-1:0]             port_entry;
  logic      [Lines-1:0]                             port_holds;
  index_t    [Lines-1:0]                             port_index;
  logic      [Lines-1:0]                             play;
  logic      [Lines-1:0][EntryWidth-1:0]             play_entry;
  logic      [Lines-1:0]                             play_preempted;
  index_t    [Lines-1:0]                             play_count;
  logic      [Lines-1:0]                             out_valid;
  index_t    [Lines-1:0]                             out_index;
  logic      [Lines-1:0]                             sequence_passed;
  logic      [Lines-1:0]                             sequence_started;
  logic      [Lines-1:0]                             sequence_complete;
  relative_t [Lines-1:0]                             last_offset;
  relative_t [Lines-1:0]                             last_relative;
  relative_t [Lines-1:0][           3:0]             byte_offset;
  relative_t [Lines-1:0][           3:0]             byte_relative;
  logic      [Lines-1:0]                             write;
  fill_t     [Lines-1:0]                             write_pointer;
  logic      [Lines-1:0]                             read;
  address_t  [Lines-1:0]                             read_address;
  address_t  [Lines-1:0]                             read_address_q;
  fill_t     [Lines-1:0][    Frames-1:0]             start;

  assign holder = u_arbiter.holder_q;
  assign holder_line = u_arbiter.holder_line_q;
  assign holder_play = u_arbiter.holder_play_q;
  assign holder_single = u_arbiter.holder_single_q;
  assign holder_judged = u_arbiter.holder_judged_q;
  assign holder_merged = u_arbiter.holder_merged_q;
  assign merged_line = u_arbiter.merged_line;
  assign merged_play = u_arbiter.merged_play;
  assign take = u_arbiter.take;
  assign play_start = u_arbiter.play_start;
  assign space_ok = u_arbiter.space_ok;

  for (genvar l = 0; l < Lines; l++) begin : g_unit
    assign allocate[l] = u_arbiter.g_line[l].u_line.allocate;
    assign place[l] = u_arbiter.g_line[l].u_line.free_entry_q;
    assign held[l] = u_arbiter.g_line[l].u_line.held_q;
    assign stream[l] = u_arbiter.g_line[l].u_line.stream_q;
    assign preempted[l] = u_arbiter.g_line[l].u_line.preempted_q;
    assign released[l] = u_arbiter.g_line[l].u_line.release_entry;
    assign older[l] = u_arbiter.g_line[l].u_line.older_q;
    assign written[l] = u_arbiter.g_line[l].u_line.written_q;
    assign numbered[l] = u_arbiter.g_line[l].u_line.numbered_q;
    assign unnumbered[l] = u_arbiter.g_line[l].u_line.unnumbered_q;
    assign overlong[l] = u_arbiter.g_line[l].u_line.overlong_q;
    assign errored[l] = u_arbiter.g_line[l].u_line.errored_q;
    assign sequence_index[l] = u_arbiter.g_line[l].u_line.sequence_index_q;
    assign port_entry_valid[l] = u_arbiter.g_line[l].u_line.port_entry_valid_q;
    assign port_entry[l] = u_arbiter.g_line[l].u_line.port_entry_q;
    assign port_holds[l] = u_arbiter.g_line[l].u_line.port_held_q;
    assign port_index[l] = u_arbiter.g_line[l].u_line.port_index_q;
    assign play[l] = u_arbiter.g_line[l].u_line.play_q;
    assign play_entry[l] = u_arbiter.g_line[l].u_line.play_entry_q;
    assign play_preempted[l] = u_arbiter.g_line[l].u_line.play_preempted_q;
    assign play_count[l] = u_arbiter.g_line[l].u_line.play_count_q;
    assign out_valid[l] = u_arbiter.g_line[l].u_line.out_valid_q;
    assign out_index[l] = u_arbiter.g_line[l].u_line.out_index_q;
    assign sequence_passed[l] = u_arbiter.g_line[l].u_line.sequence_passed;
    assign sequence_started[l] = u_arbiter.g_line[l].u_line.u_sequence.started_q;
    assign sequence_complete[l] = u_arbiter.g_line[l].u_line.u_sequence.complete_q;
    assign last_offset[l] = u_arbiter.g_line[l].u_line.u_sequence.last_offset_q;
    assign last_relative[l] = u_arbiter.g_line[l].u_line.u_sequence.last_relative_q;
    assign byte_offset[l] = u_arbiter.g_line[l].u_line.u_sequence.byte_offset_q;
    assign byte_relative[l] = u_arbiter.g_line[l].u_line.u_sequence.byte_relative_q;
    assign write[l] = u_arbiter.g_line[l].u_line.write;
    assign write_pointer[l] = u_arbiter.g_line[l].u_line.write_pointer_q;
    assign read[l] = u_arbiter.g_line[l].u_line.read;
    assign read_address[l] = u_arbiter.g_line[l].u_line.read_address;
    assign read_address_q[l] = u_arbiter.g_line[l].u_line.read_address_q;
    assign start[l] = u_arbiter.g_line[l].u_line.start_q;
  end

  // Number the frames at each port by their first beats and the beats of each frame from 0, and
  // note the frame that each buffer entry was allocated to. One buffer address, chosen at the
  // first step, keeps the frame and beat written there, and a played beat read from it is named
  // by them. Because the address is free, this checks every address.
  frame_count_t [Lines-1:0]             port_frame;
  frame_count_t [Lines-1:0]             port_frame_q;
  index_t       [Lines-1:0]             port_beat;
  index_t       [Lines-1:0]             port_beat_q;
  frame_count_t [Lines-1:0][Frames-1:0] entry_frame_q;
  address_t                             chosen_address_q;
  frame_count_t [Lines-1:0]             shadow_frame_q;
  index_t       [Lines-1:0]             shadow_beat_q;
  logic         [Lines-1:0]             chosen_read_q;
  frame_count_t [Lines-1:0]             played_frame;
  index_t       [Lines-1:0]             played_beat;
  logic         [Lines-1:0]             late_q;

  always_ff @(posedge clk) begin
    chosen_address_q <= chosen_address_q;
  end

  for (genvar l = 0; l < Lines; l++) begin : g_frame
    logic port_first;

    assign port_first = line_beat[l].valid && line_beat[l].first;
    assign port_frame[l] = port_first ? port_frame_q[l] + 1'b1 : port_frame_q[l];
    assign port_beat[l] = port_first ? '0 : port_beat_q[l];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_frame_q[l]  <= '0;
        port_beat_q[l]   <= '0;
        entry_frame_q[l] <= '0;
        chosen_read_q[l] <= 1'b0;
      end else begin
        port_frame_q[l] <= port_frame[l];
        if (line_beat[l].valid) port_beat_q[l] <= port_beat[l] + 1'b1;
        if (allocate[l]) entry_frame_q[l][place[l]] <= port_frame[l];
        chosen_read_q[l] <= read[l] && read_address[l] == chosen_address_q;
      end
    end

    // The shadow is free after reset, as the buffer is
    always_ff @(posedge clk) begin
      if (write[l] && write_pointer[l][AddressWidth-1:0] == chosen_address_q) begin
        shadow_frame_q[l] <= port_frame[l];
        shadow_beat_q[l]  <= port_beat[l];
      end
    end

    // A played beat is named by the shadow when it was read from the chosen address, and by the
    // player's entry and count otherwise
    assign played_frame[l] = chosen_read_q[l] ? shadow_frame_q[l] : entry_frame_q[l][play_entry[l]];
    assign played_beat[l] = chosen_read_q[l] ? shadow_beat_q[l] : out_index[l];

    // Note the beats after beat 5 of a frame
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) late_q[l] <= 1'b0;
      else if (line_beat[l].valid) late_q[l] <= (late_q[l] && !port_first) || port_beat[l] == 5;
    end

    // The payload starts by byte 86 (beat 5), after an 802.1Q tag, IPv4 options of 40 bytes and
    // the UDP header, so the sequence beat comes before beat 23, well inside the longest size
    kw_fv_assume assume_start_early (
        .clk   (clk),
        .enable(rst_n),
        .holds (!(line_beat[l].start && late_q[l]))
    );
  end

  // Note by place which held frames of a line arrived before which, and which frames were
  // preempted. Both are set when the place is allocated, from the harness's own view of the
  // arbiter, so the properties below do not read the line's order structure.
  logic  [Lines-1:0][    Frames-1:0][Frames-1:0] arrived_q;
  logic  [Lines-1:0][    Frames-1:0]             cut_before_q;
  logic  [Lines-1:0][EntryWidth-1:0]             holder_place;
  logic  [Lines-1:0]                             free_before_q;
  logic  [Lines-1:0]                             room_before_q;
  fill_t [Lines-1:0][    Frames-1:0]             behind;

  for (genvar l = 0; l < Lines; l++) begin : g_history
    logic  [Frames-1:0] allocated;
    logic               cut_now;
    fill_t              used_beats;

    assign allocated = allocate[l] ? Frames'(1) << place[l] : '0;
    assign holder_place[l] = holder_play ? play_entry[l] : port_entry[l];
    assign cut_now = holder && holder_line == 1'(l) && |u_arbiter.preempt;

    for (genvar k = 0; k < Frames; k++) begin : g_place
      // Beats behind the write pointer from the place's first beat
      assign behind[l][k] = write_pointer[l] - start[l][k];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          arrived_q[l][k]    <= '0;
          cut_before_q[l][k] <= 1'b0;
        end else if (allocated[k]) begin
          arrived_q[l][k]    <= held[l] & ~allocated;
          cut_before_q[l][k] <= 1'b0;
        end else begin
          arrived_q[l][k] <= arrived_q[l][k] & ~allocated;
          if (cut_now && holder_place[l] == EntryWidth'(k)) cut_before_q[l][k] <= 1'b1;
        end
      end
    end

    // The used beats run from the first beat of the oldest held frame to the latest beat written
    always_comb begin
      used_beats = '0;
      for (int k = 0; k < Frames; k++) begin
        if (held[l][k] && behind[l][k] > used_beats) used_beats = behind[l][k];
      end
    end

    // A first beat sees a place free that was free in the cycle before, and the room in beats
    // left after that cycle's write
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_before_q[l] <= 1'b1;
        room_before_q[l] <= 1'b1;
      end else begin
        free_before_q[l] <= |(~held[l] & ~allocated);
        room_before_q[l] <= 32'(used_beats) + 32'(write[l]) + FrameBeats <= Depth;
      end
    end
  end

  // Follow the merged frames and the merged frame status
  logic                        merged_first;
  frame_count_t                merged_frame_number;
  index_t                      merged_beat_number;
  index_t                      open_beat_q;
  logic                        merged_last_q;
  logic                        beats_open_q;
  logic                        merged_seen_q;
  logic         [TagWidth-1:0] merged_tag_q;
  logic                        open_line_q;
  frame_count_t                open_frame_q;
  logic                        status_open_q;
  logic                        status_done_q;
  logic         [TagWidth-1:0] status_tag_q;

  assign merged_first = merged_beat.valid && merged_beat.first;
  assign merged_frame_number = merged_play ? played_frame[merged_line] : port_frame[merged_line];
  assign merged_beat_number = merged_play ? played_beat[merged_line] : port_beat[merged_line];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merged_last_q <= 1'b0;
      beats_open_q  <= 1'b0;
      merged_seen_q <= 1'b0;
      merged_tag_q  <= '1;
      open_line_q   <= 1'b0;
      open_frame_q  <= '0;
      open_beat_q   <= '0;
      status_open_q <= 1'b0;
      status_done_q <= 1'b0;
      status_tag_q  <= '0;
    end else begin
      merged_last_q <= merged_beat.valid;
      if (merged_beat.valid) begin
        beats_open_q <= !merged_beat.last;
        open_beat_q  <= merged_beat_number;
      end
      if (merged_first) begin
        merged_seen_q <= 1'b1;
        merged_tag_q  <= merged_tag_q + 1'b1;
        open_line_q   <= merged_line;
        open_frame_q  <= merged_frame_number;
      end
      if (merged_frame.start || merged_frame.finish) status_open_q <= !merged_frame.finish;
      if (merged_frame.start) status_tag_q <= merged_frame.tag;
      if (merged_first) status_done_q <= 1'b0;
      else if (merged_frame.finish) status_done_q <= 1'b1;
    end
  end

  // At most one frame enters the merged stream at an edge, by pass-through, preemption or play
  kw_fv_assert merged_one_start (
      .clk   (clk),
      .enable(rst_n),
      .holds (!(&take) && !(|take && |play_start) && !(&play_start))
  );

  // A frame is preempted at most once: a holder preempted before is never preempted again
  kw_fv_assert preempted_once (
      .clk   (clk),
      .enable(rst_n),
      .holds (!(|u_arbiter.preempt && cut_before_q[holder_line][holder_place[holder_line]]))
  );

  // A one-beat frame never preempts: it enters the merged stream only while the stream is free
  kw_fv_assert runt_never_preempts (
      .clk   (clk),
      .enable(rst_n),
      .holds (!(merged_first && merged_beat.last && !merged_play && holder && !u_arbiter.abort))
  );

  // A play of a frame preempted before starts only in a cycle in which the line asks the window
  // about its number, and the window does not find that number received
  logic [Lines-1:0][Frames-1:0] received;
  logic [Lines-1:0]             checked_play;

  assign received = u_arbiter.check_duplicate | u_arbiter.check_stale;

  for (genvar l = 0; l < Lines; l++) begin : g_preempted_play
    logic [EntryWidth-1:0] chosen;

    assign chosen = u_arbiter.g_line[l].u_line.wait_entry;
    assign checked_play[l] = !(play_start[l] && cut_before_q[l][chosen]) ||
        (u_arbiter.received_check[l][chosen] && !received[l][chosen]);
  end

  kw_fv_assert preempted_play_checked (
      .clk   (clk),
      .enable(rst_n),
      .holds (&checked_play)
  );

  // A place is allocated only while it is free, and a first beat taken under the two-line rules
  // gets a place when one was free in the cycle before, that is, released two edges or more
  // before, and the beats left room for a frame of the longest size
  logic [Lines-1:0] place_free;

  for (genvar l = 0; l < Lines; l++) begin : g_place_free
    logic wants;

    assign wants = line_beat[l].valid && line_beat[l].first && !line_beat[l].last &&
        acfg.enable[l] && u_arbiter.dual[l];
    assign place_free[l] = (!allocate[l] || !held[l][place[l]]) &&
        (!(wants && free_before_q[l] && room_before_q[l]) || allocate[l]);
  end

  kw_fv_assert line_place_free (
      .clk   (clk),
      .enable(rst_n),
      .holds (&place_free)
  );

  // The merged beat is the beat of the line and source that the arbiter selects
  beat_t named_beat;

  assign named_beat = merged_play ? u_arbiter.play_beat[merged_line] : line_beat[merged_line];

  kw_fv_assert merged_beat_named (
      .clk(clk),
      .enable(rst_n),
      .holds (!merged_beat.valid || (named_beat.valid && named_beat.data == merged_beat.data &&
                                     named_beat.first == merged_beat.first &&
                                     (named_beat.last || u_arbiter.cut) == merged_beat.last))
  );

  // A two-line frame is cut only at its last beat of the longest size
  kw_fv_assert merged_cut_at_limit (
      .clk(clk),
      .enable(rst_n),
      .holds (!u_arbiter.cut || (merged_beat.valid && !holder_single && !named_beat.last &&
                                 merged_beat_number == IndexWidth'(FrameBeats - 1)))
  );

  // A merged first beat is beat 0 of its frame, and every later merged beat continues the open
  // merged frame with the next beat of the same frame of the same line
  kw_fv_assert merged_beat_in_frame (
      .clk(clk),
      .enable(rst_n),
      .holds (!merged_beat.valid || (merged_beat.first ? merged_beat_number == '0 :
                                     beats_open_q && merged_line == open_line_q &&
                                     merged_frame_number == open_frame_q &&
                                     merged_beat_number == open_beat_q + 1'b1))
  );

  // The merged tag steps with every merged first beat, and the frame tag follows it
  kw_fv_assert merged_tag_steps (
      .clk(clk),
      .enable(rst_n),
      .holds (u_arbiter.tag_q == merged_tag_q && (merged_seen_q || merged_tag_q == '1) &&
               u_arbiter.frame_tag_q == (merged_seen_q ? merged_tag_q : merged_tag_q + 1'b1))
  );

  // One start and then one finish per merged frame, never the status of two frames at one edge
  kw_fv_assert merged_status_in_order (
      .clk(clk),
      .enable(rst_n),
      .holds (!(merged_frame.start && status_open_q) &&
               !(merged_frame.finish && !merged_frame.start && !status_open_q))
  );

  kw_fv_assert merged_status_once (
      .clk   (clk),
      .enable(rst_n),
      .holds (!merged_frame.start || !status_done_q)
  );

  // The status names the latest merged frame, and its finish keeps the tag of its start and
  // follows a merged beat
  kw_fv_assert merged_status_of_latest (
      .clk(clk),
      .enable(rst_n),
      .holds (!(merged_frame.start || merged_frame.finish) ||
               (merged_seen_q && merged_frame.tag == merged_tag_q))
  );

  kw_fv_assert merged_status_tag_kept (
      .clk   (clk),
      .enable(rst_n),
      .holds (!merged_frame.finish || merged_frame.start || merged_frame.tag == status_tag_q)
  );

  kw_fv_assert merged_finish_after_beat (
      .clk   (clk),
      .enable(rst_n),
      .holds (!merged_frame.finish || merged_last_q)
  );

  // Follow the window inputs as kw_arbiter drives them, which the window proof assumes
  logic                        judge;
  logic                        judge_early;
  logic [     NumberWidth-1:0] judge_number;
  logic [FilterIndexWidth-1:0] judge_channel;
  logic                        judge_q;
  logic                        judge_before_q;
  logic [     NumberWidth-1:0] number_q;
  logic                        latest_new_q;
  logic [FilterIndexWidth-1:0] latest_channel_q;
  logic [     NumberWidth-1:0] latest_number_q;

  assign judge = u_arbiter.judge;
  assign judge_early = u_arbiter.judge_early;
  assign judge_number = u_arbiter.judge_number;
  assign judge_channel = u_arbiter.merged_beat.channel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judge_q          <= 1'b0;
      judge_before_q   <= 1'b0;
      number_q         <= '0;
      latest_new_q     <= 1'b0;
      latest_channel_q <= '0;
      latest_number_q  <= '0;
    end else begin
      judge_q        <= judge;
      judge_before_q <= judge_q;
      number_q       <= judge_number;
      if (judge) begin
        latest_new_q     <= u_arbiter.verdict_new;
        latest_channel_q <= judge_channel;
        latest_number_q  <= judge_number;
      end
    end
  end

  // Verdicts never fall in two cycles in a row
  kw_fv_assert window_judge_apart (
      .clk   (clk),
      .enable(rst_n),
      .holds (!(judge && judge_q))
  );

  // A number completed a beat early was there in the cycle before, with no verdict before that
  kw_fv_assert window_early_apart (
      .clk   (clk),
      .enable(rst_n),
      .holds (!(judge && judge_early) || !judge_before_q)
  );

  kw_fv_assert window_early_number (
      .clk   (clk),
      .enable(rst_n),
      .holds (!(judge && judge_early) || judge_number == number_q)
  );

  // A mark clear comes only while the latest verdict is new, and names the latest judged number
  kw_fv_assert window_clear_after_new (
      .clk   (clk),
      .enable(rst_n),
      .holds (!u_arbiter.clear || latest_new_q)
  );

  kw_fv_assert window_clear_number (
      .clk(clk),
      .enable(rst_n),
      .holds (u_arbiter.judged_channel_q == latest_channel_q &&
               u_arbiter.judged_number_q == latest_number_q)
  );

  // Invariants for the induction, by line
  logic [Lines-1:0]             player_holds;
  logic [Lines-1:0]             player_entry;
  logic [Lines-1:0]             player_count;
  logic [Lines-1:0]             port_count;
  logic [Lines-1:0][Frames-1:0] entry_sizes;
  logic [Lines-1:0]             port_entry_kept;
  logic [Lines-1:0]             places;
  logic [Lines-1:0]             preempted_kept;
  logic [Lines-1:0]             sequence_reader;
  logic [Lines-1:0]             port_held_kept;
  logic [Lines-1:0]             abort_kept;
  logic [Lines-1:0][Frames-1:0] number_kept;
  logic [Lines-1:0]             sequence_bound;

  for (genvar l = 0; l < Lines; l++) begin : g_invariant
    index_t                          port_beats;
    index_t                          port_written;
    logic   [Frames-1:0][Frames-1:0] pair_kept;
    logic   [Frames-1:0]             newest;
    logic   [Frames-1:0]             mark_kept;
    logic   [       3:0]             bytes_kept;
    logic                            port_held;
    logic                            armed;

    assign port_held = port_holds[l];
    assign armed = u_arbiter.g_line[l].u_line.abort_armed_q;

    assign port_beats = port_index[l] >= IndexWidth'(2) ? IndexWidth'(2) : port_index[l];
    assign port_written = written[l][port_entry[l]];

    // The line plays exactly while the merge holder is its play, from a held entry in the
    // stream, and never past the beats written
    assign player_holds[l] = play[l] == (holder && holder_play && holder_line == 1'(l)) &&
        (!out_valid[l] || play[l]);
    assign player_entry[l] = !play[l] || (held[l][play_entry[l]] && stream[l][play_entry[l]]);
    assign player_count[l] = !play[l] ||
        (play_count[l] != '0 && play_count[l] <= written[l][play_entry[l]] &&
         (!out_valid[l] || out_index[l] + 1'b1 == play_count[l]));

    // The port counts the beats of its frame as the harness does, and has passed the sequence
    // beat of a numbered frame
    assign port_count[l] = (port_index[l] == '1 || port_beat_q[l] == port_index[l]) &&
        IndexWidth'(beats[l]) == port_beats &&
        started[l] == sequence_started[l] && (!started[l] || port_index[l] >= IndexWidth'(3)) &&
        !(port_held && numbered[l][port_entry[l]] && !sequence_passed[l]);

    // A held entry has 1 beat to the longest size, a numbered one its sequence beat at beat 3 or
    // later, and one known to have ended errored is in the stream, because a waiting one is
    // dropped at once
    for (genvar k = 0; k < Frames; k++) begin : g_entry
      assign entry_sizes[l][k] =
          (!held[l][k] || (written[l][k] != '0 && written[l][k] <= IndexWidth'(FrameBeats) &&
                           (!overlong[l][k] || written[l][k] == IndexWidth'(FrameBeats)))) &&
          (!numbered[l][k] ||
           (sequence_index[l][k] >= IndexWidth'(3) && sequence_index[l][k] <= written[l][k])) &&
          !(held[l][k] && errored[l][k] && !stream[l][k]);

      // Of two held places exactly one arrived first, its first beat lies further behind the
      // write pointer, and the line's order structure agrees
      for (genvar m = 0; m < Frames; m++) begin : g_other
        if (k == m) begin : g_same
          assign pair_kept[k][m] = !arrived_q[l][k][k] && !older[l][k][k];
        end else begin : g_pair
          assign pair_kept[k][m] = !(held[l][k] && held[l][m]) ||
              (arrived_q[l][k][m] != arrived_q[l][m][k] && older[l][k][m] == arrived_q[l][k][m] &&
               (!arrived_q[l][k][m] || behind[l][m] > behind[l][k]));
        end
      end

      assign newest[k] = EntryWidth'(k) == port_entry[l] || !held[l][k] ||
          arrived_q[l][port_entry[l]][k];
      assign mark_kept[k] = !held[l][k] || preempted[l][k] == cut_before_q[l][k];

      // A held frame without a number is the frame at its port. Past its sequence beat it is
      // known to have no channel and passes through.
      assign number_kept[l][k] = !held[l][k] || numbered[l][k] ||
          (port_held && port_entry[l] == EntryWidth'(k) &&
           (!sequence_passed[l] ||
            (unnumbered[l][k] && stream[l][k] && !(play[l] && play_entry[l] == EntryWidth'(k)))));
    end

    // The sequence beat of a frame whose payload has started comes before beat 23, and a held
    // frame at the port is past the longest size only after its beat of that size
    relative_t sequence_beats;

    assign sequence_beats = last_relative[l] >>> 4;
    assign sequence_bound[l] = late_q[l] == (port_index[l] >= IndexWidth'(6)) &&
        (!(sequence_started[l] && !sequence_passed[l]) ||
         relative_t'(port_index[l]) + sequence_beats <= 10'sd22) &&
        (!(port_held && overlong[l][port_entry[l]]) || port_index[l] > IndexWidth'(FrameBeats));

    // The port follows its held frame, the newest held, past the longest size, and a play is
    // armed for a drop only on its first beat, while the port frame has every beat written and
    // goes on
    assign port_held_kept[l] = (!port_entry_valid[l] || port_held) &&
        (!port_held || (in_frame[l] && held[l][port_entry[l]] && &newest &&
                        (port_entry_valid[l] || overlong[l][port_entry[l]])));
    assign abort_kept[l] = !armed ||
        (play[l] && out_valid[l] && out_index[l] == '0 && port_entry_valid[l] &&
         port_entry[l] == play_entry[l] && port_written == IndexWidth'(FrameBeats) &&
         !overlong[l][port_entry[l]]);

    // The frame at the port is written into its entry beat by beat, up to the longest size
    assign port_entry_kept[l] = !port_entry_valid[l] ||
        (in_frame[l] && held[l][port_entry[l]] &&
         (overlong[l][port_entry[l]] ?
              port_written == IndexWidth'(FrameBeats) &&
              port_index[l] == IndexWidth'(FrameBeats + 1) :
              port_written == port_index[l] && port_index[l] <= IndexWidth'(FrameBeats)));

    // A held place in the stream is the place of the holder, unless the holder passed through and
    // was judged, or it is the only held place, with the longest size written, after a cut there
    logic [Frames-1:0] stream_owned;

    for (genvar k = 0; k < Frames; k++) begin : g_stream
      assign stream_owned[k] = !(held[l][k] && stream[l][k]) ||
          (holder && holder_line == 1'(l) && holder_place[l] == EntryWidth'(k) &&
           (holder_play || !holder_judged)) ||
          (port_holds[l] && port_entry[l] == EntryWidth'(k) && held[l] == Frames'(1) << k &&
           written[l][k] == IndexWidth'(FrameBeats));
    end

    // Held places keep their arrival order, and the registered room names a free place unless a
    // frame was allocated in the cycle before
    assign places[l] = &pair_kept && &stream_owned &&
        (!space_ok[l] || in_frame[l] || !held[l][place[l]]);

    // The preempted bit of a held place is the harness's note, and a play keeps its frame's bit
    assign preempted_kept[l] = &mark_kept &&
        (!play[l] || play_preempted[l] == preempted[l][play_entry[l]]);

    // The sequence field reader keeps its bytes within 8 of the last one, and a complete number
    // not yet passed had its last byte in the beat before
    for (genvar j = 0; j < 4; j++) begin : g_byte
      relative_t offset_gap;
      relative_t relative_gap;

      // Take the gaps in the reader's own width, because its positions wrap in a long frame
      assign offset_gap = last_offset[l] - byte_offset[l][j];
      assign relative_gap = last_relative[l] - byte_relative[l][j];
      assign bytes_kept[j] = offset_gap >= 0 && offset_gap <= 7 &&
          (!sequence_started[l] || (relative_gap >= 0 && relative_gap <= 7));
    end

    assign sequence_reader[l] = &bytes_kept && last_offset[l] >= 0 &&
        last_offset[l] <= 10'sd262 && (!sequence_complete[l] || sequence_started[l]) &&
        (!(sequence_started[l] && !sequence_complete[l]) || last_relative[l] >= 0) &&
        (!(sequence_complete[l] && !sequence_passed[l]) ||
         (last_relative[l] >= -10'sd16 && last_relative[l] <= -10'sd1));
  end

  // Invariants of the buffer shadow, by line
  logic [Lines-1:0][Frames-1:0]             shadow_kept;
  logic [Lines-1:0]                         writer_kept;
  logic [Lines-1:0]                         reader_kept;
  logic [Lines-1:0][Frames-1:0][Frames-1:0] ranges_apart;

  for (genvar l = 0; l < Lines; l++) begin : g_buffer
    logic [EntryWidth-1:0] entry;

    assign entry = port_entry[l];

    for (genvar k = 0; k < Frames; k++) begin : g_entry
      address_t offset;

      // A written beat of a held entry at the chosen address is the beat of its frame at its
      // offset
      assign offset = chosen_address_q - start[l][k][AddressWidth-1:0];
      assign shadow_kept[l][k] = !held[l][k] || 32'(offset) >= 32'(written[l][k]) ||
          (shadow_frame_q[l] == entry_frame_q[l][k] && shadow_beat_q[l] == IndexWidth'(offset));

      // Held entries lie one after the other behind the write pointer, each older one ending
      // before the next one starts
      for (genvar m = 0; m < Frames; m++) begin : g_other
        assign ranges_apart[l][k][m] = k == m || !held[l][k] || !held[l][m] ||
            (behind[l][k] != behind[l][m] &&
             (behind[l][k] < behind[l][m] ||
              behind[l][k] - behind[l][m] >= FillWidth'(written[l][k])));
      end
    end

    // The write pointer is past the beats of every held entry, follows the beats written for the
    // frame at the port with room for the rest of it, and leaves room for a whole frame when the
    // registered room says so at a first beat
    logic [Frames-1:0] past;
    logic [Frames-1:0] room;
    logic [Frames-1:0] frame_room;

    for (genvar k = 0; k < Frames; k++) begin : g_room
      assign past[k] = !held[l][k] ||
          (FillWidth'(written[l][k]) <= behind[l][k] && behind[l][k] <= FillWidth'(Depth));
      assign room[k] = EntryWidth'(k) == entry || !held[l][k] ||
          32'(behind[l][k]) + FrameBeats - 32'(written[l][entry]) <= Depth;
      assign frame_room[k] = !held[l][k] || 32'(behind[l][k]) + FrameBeats <= Depth;
    end

    assign writer_kept[l] = &past && (!space_ok[l] || in_frame[l] || &frame_room) &&
        (!port_entry_valid[l] ||
         (entry_frame_q[l][entry] == port_frame_q[l] &&
          behind[l][entry] == FillWidth'(written[l][entry]) && (overlong[l][entry] || &room)));

    // The player reads on from the entry's first beat, and its output beat is the beat at the
    // player's count
    logic [EntryWidth-1:0] played;

    assign played = play_entry[l];
    assign reader_kept[l] = !play[l] ||
        (read_address_q[l] == start[l][played][AddressWidth-1:0] + AddressWidth'(play_count[l]) &&
         (!(out_valid[l] && chosen_read_q[l]) ||
          (shadow_frame_q[l] == entry_frame_q[l][played] && shadow_beat_q[l] == out_index[l])));
  end

  kw_fv_assert line_buffer_shadow (
      .clk   (clk),
      .enable(rst_n),
      .holds (&shadow_kept)
  );

  kw_fv_assert line_buffer_ranges (
      .clk   (clk),
      .enable(rst_n),
      .holds (&ranges_apart)
  );

  kw_fv_assert line_buffer_writer (
      .clk   (clk),
      .enable(rst_n),
      .holds (&writer_kept)
  );

  kw_fv_assert line_buffer_reader (
      .clk   (clk),
      .enable(rst_n),
      .holds (&reader_kept)
  );

  kw_fv_assert line_player_holds (
      .clk   (clk),
      .enable(rst_n),
      .holds (&player_holds)
  );

  kw_fv_assert line_player_entry (
      .clk   (clk),
      .enable(rst_n),
      .holds (&player_entry)
  );

  kw_fv_assert line_player_count (
      .clk   (clk),
      .enable(rst_n),
      .holds (&player_count)
  );

  kw_fv_assert line_port_count (
      .clk   (clk),
      .enable(rst_n),
      .holds (&port_count)
  );

  kw_fv_assert line_entry_sizes (
      .clk   (clk),
      .enable(rst_n),
      .holds (&entry_sizes)
  );

  kw_fv_assert line_port_entry (
      .clk   (clk),
      .enable(rst_n),
      .holds (&port_entry_kept)
  );

  kw_fv_assert line_port_held (
      .clk   (clk),
      .enable(rst_n),
      .holds (&port_held_kept)
  );

  kw_fv_assert line_abort_armed (
      .clk   (clk),
      .enable(rst_n),
      .holds (&abort_kept)
  );

  kw_fv_assert line_places (
      .clk   (clk),
      .enable(rst_n),
      .holds (&places)
  );

  kw_fv_assert line_preempted (
      .clk   (clk),
      .enable(rst_n),
      .holds (&preempted_kept)
  );

  kw_fv_assert line_number_at_port (
      .clk   (clk),
      .enable(rst_n),
      .holds (&number_kept)
  );

  kw_fv_assert line_sequence_bound (
      .clk   (clk),
      .enable(rst_n),
      .holds (&sequence_bound)
  );

  kw_fv_assert line_sequence_reader (
      .clk   (clk),
      .enable(rst_n),
      .holds (&sequence_reader)
  );

  // The frames of one line enter the merged stream in the order in which they arrived. A first
  // beat at the port enters only while no frame of its line waits, and a play starts from the
  // oldest waiting frame that is not dropped at that edge, by the harness's arrival order.
  logic [Lines-1:0] arrival_order;

  for (genvar l = 0; l < Lines; l++) begin : g_order
    logic [EntryWidth-1:0] chosen;
    logic [    Frames-1:0] dropped;
    logic [    Frames-1:0] older_waiting;

    assign chosen  = u_arbiter.g_line[l].u_line.wait_entry;
    assign dropped = released[l];

    for (genvar k = 0; k < Frames; k++) begin : g_entry
      assign older_waiting[k] = EntryWidth'(k) != chosen && held[l][k] && !stream[l][k] &&
          !dropped[k] && arrived_q[l][chosen][k];
    end

    assign arrival_order[l] = !(take[l] && |(held[l] & ~stream[l])) &&
        !(play_start[l] && |older_waiting);
  end

  kw_fv_assert line_arrival_order (
      .clk   (clk),
      .enable(rst_n),
      .holds (&arrival_order)
  );

  // Invariants for the induction, for the holder
  logic         [EntryWidth-1:0] holder_entry;
  frame_count_t                  holder_frame;
  logic                          sequence_behind;
  frame_t                        pass_status;
  logic                          status_start;
  logic                          status_finish;
  logic                          status_expected;

  assign holder_entry = play_entry[holder_line];
  assign holder_frame = holder_play ? entry_frame_q[holder_line][holder_entry] :
      port_frame_q[holder_line];
  assign sequence_behind = play[holder_line] ?
      play_count[holder_line] > sequence_index[holder_line][holder_entry] &&
      numbered[holder_line][holder_entry] : sequence_passed[holder_line];

  // An unjudged two-line holder has its place held and in the stream. When it passes through,
  // that is the place at the port, it has not been preempted before and no frame of its line
  // waits. A single-line holder's line holds no place.
  logic holder_place_held;

  assign holder_place_held = held[holder_line][holder_place[holder_line]] &&
      stream[holder_line][holder_place[holder_line]] &&
      (holder_play ||
       (port_holds[holder_line] && !cut_before_q[holder_line][holder_place[holder_line]]));

  kw_fv_assert holder_place_kept (
      .clk(clk),
      .enable(rst_n),
      .holds ((!(holder && !holder_single && !holder_judged) || holder_place_held) &&
               !(holder && !holder_play && (held[holder_line] & ~stream[holder_line]) != '0) &&
               !(holder && holder_single && held[holder_line] != '0))
  );

  // A single-line frame is never played or judged
  kw_fv_assert holder_single_passes (
      .clk   (clk),
      .enable(rst_n),
      .holds (!(holder && holder_single && (holder_play || holder_judged)))
  );

  // A frame holds the stream or waits only after a first merged beat
  kw_fv_assert merged_seen_before (
      .clk   (clk),
      .enable(rst_n),
      .holds (!(holder || |held) || merged_seen_q)
  );

  // The open merged frame is the holder's frame
  kw_fv_assert holder_frame_open (
      .clk(clk),
      .enable(rst_n),
      .holds (!(holder && (holder_merged || !holder_play)) ||
               (beats_open_q && open_line_q == holder_line && open_frame_q == holder_frame &&
                (holder_play || in_frame[holder_line]) && holder_merged &&
                (holder_play ? play_count[holder_line] == open_beat_q + 1'b1 +
                     IndexWidth'(out_valid[holder_line]) :
                     port_beat_q[holder_line] == open_beat_q + 1'b1)))
  );

  // A play holds the stream from the cycle of its first beat
  kw_fv_assert holder_play_first (
      .clk(clk),
      .enable(rst_n),
      .holds (!(holder && holder_play && !holder_merged) ||
               (out_valid[holder_line] && out_index[holder_line] == '0))
  );

  // The merged frame status is open exactly while a frame that shows it holds the stream, or
  // until its finish
  assign pass_status = line_frame[u_arbiter.pass_line_q];
  assign status_start = (u_arbiter.single_pass_q && pass_status.start) || u_arbiter.dual_start_q;
  assign status_finish = ((u_arbiter.single_pass_q || u_arbiter.judged_pass_q) &&
                          pass_status.finish) || u_arbiter.play_finish_q || u_arbiter.cut_finish_q;
  assign status_expected = (holder && holder_single && !status_start) ||
      (holder && !holder_single && holder_judged && !u_arbiter.dual_start_q) ||
      (status_finish && !status_start);

  kw_fv_assert status_follows_holder (
      .clk(clk),
      .enable(rst_n),
      .holds(status_open_q == status_expected && (!status_open_q || status_tag_q == merged_tag_q))
  );

  // The finish of a frame cut at the longest size follows the cut, after which the stream is free
  kw_fv_assert status_cut_after_holder (
      .clk   (clk),
      .enable(rst_n),
      .holds (!(u_arbiter.cut_finish_q && holder))
  );

  kw_fv_assert status_done_after_holder (
      .clk   (clk),
      .enable(rst_n),
      .holds (!(holder && holder_merged && status_done_q))
  );

  // A frame judged new has its sequence beat behind it, and holds with the latest verdict
  kw_fv_assert holder_judged_once (
      .clk   (clk),
      .enable(rst_n),
      .holds (!(holder && holder_judged) || sequence_behind)
  );

  kw_fv_assert holder_judged_latest (
      .clk   (clk),
      .enable(rst_n),
      .holds (!(holder && holder_judged) || latest_new_q)
  );

  // Reach each verdict, a preemption, a play and a mark clear
  kw_fv_cover reach_new (
      .clk   (clk),
      .enable(rst_n),
      .holds (judge && u_arbiter.verdict_new)
  );

  kw_fv_cover reach_duplicate (
      .clk   (clk),
      .enable(rst_n),
      .holds (judge && u_arbiter.verdict_duplicate)
  );

  kw_fv_cover reach_stale (
      .clk   (clk),
      .enable(rst_n),
      .holds (judge && u_arbiter.verdict_stale)
  );

  kw_fv_cover reach_preemption (
      .clk   (clk),
      .enable(rst_n),
      .holds (|u_arbiter.preempt)
  );

  kw_fv_cover reach_play (
      .clk   (clk),
      .enable(rst_n),
      .holds (merged_beat.valid && merged_play)
  );

  kw_fv_cover reach_clear (
      .clk   (clk),
      .enable(rst_n),
      .holds (u_arbiter.clear)
  );

  // Reach a first beat of the leading line that meets the play of a frame preempted before and
  // waits, where it would have preempted any other unjudged holder
  logic [Lines-1:0] preempted_wait;

  for (genvar l = 0; l < Lines; l++) begin : g_preempted_wait
    assign preempted_wait[l] = holder && holder_play && holder_line != 1'(l) && !holder_judged &&
        cut_before_q[holder_line][holder_place[holder_line]] && u_arbiter.lead_q == 1'(l) &&
        u_arbiter.dual[l] && u_arbiter.port_start[l] && !u_arbiter.waiting[l] && !take[l];
  end

  kw_fv_cover reach_preempted_wait (
      .clk   (clk),
      .enable(rst_n),
      .holds (|preempted_wait)
  );

  // Reach a one-beat frame of the leading line that meets an unjudged holder of the other line,
  // which a longer frame would preempt
  logic [Lines-1:0] runt_held;

  for (genvar l = 0; l < Lines; l++) begin : g_runt_held
    assign runt_held[l] = line_beat[l].valid && line_beat[l].first && line_beat[l].last &&
        u_arbiter.port_start[l] && !u_arbiter.waiting[l] && u_arbiter.dual[l] &&
        u_arbiter.lead_q == 1'(l) && u_arbiter.preemptable && holder_line != 1'(l);
  end

  kw_fv_cover reach_runt_held (
      .clk   (clk),
      .enable(rst_n),
      .holds (|runt_held)
  );

  // Reach a frame preempted before its sequence beat that is dropped by rule 8, from the check of
  // its number, without a play after the preemption
  logic [Lines-1:0][Frames-1:0] early_cut_q;
  logic [Lines-1:0][Frames-1:0] replayed_q;
  logic [Lines-1:0]             early_cut_dropped;

  for (genvar l = 0; l < Lines; l++) begin : g_early_cut
    logic [Frames-1:0] dropped_unplayed;

    for (genvar k = 0; k < Frames; k++) begin : g_place
      logic cut_here;

      assign cut_here = holder && holder_line == 1'(l) && |u_arbiter.preempt &&
          holder_place[l] == EntryWidth'(k);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          early_cut_q[l][k] <= 1'b0;
          replayed_q[l][k]  <= 1'b0;
        end else if (allocate[l] && place[l] == EntryWidth'(k)) begin
          early_cut_q[l][k] <= 1'b0;
          replayed_q[l][k]  <= 1'b0;
        end else begin
          if (cut_here) early_cut_q[l][k] <= !numbered[l][k];
          if (cut_here) replayed_q[l][k] <= 1'b0;
          else if (play_start[l] && u_arbiter.g_line[l].u_line.wait_entry == EntryWidth'(k)) begin
            replayed_q[l][k] <= 1'b1;
          end
        end
      end

      assign dropped_unplayed[k] = held[l][k] && !stream[l][k] && early_cut_q[l][k] &&
          !replayed_q[l][k] && u_arbiter.received_check[l][k] && received[l][k] && released[l][k];
    end

    assign early_cut_dropped[l] = |dropped_unplayed;
  end

  kw_fv_cover reach_early_cut_dropped (
      .clk   (clk),
      .enable(rst_n),
      .holds (|early_cut_dropped)
  );

`ifndef KW_FV_QUEUE
  // Reach the last beat of a played frame of the longest size that the buffer takes. With the
  // buffers of KW_FV_QUEUE that frame has 96 beats, which is past the depth of a cover run.
  kw_fv_cover reach_long_play (
      .clk(clk),
      .enable(rst_n),
      .holds (merged_beat.valid && merged_play &&
               out_index[merged_line] == IndexWidth'(FrameBeats - 1))
  );
`else
  // Note two frames that wait in one line at once, and reach the play of the younger one after
  // the older one has played to its last beat
  logic         [Lines-1:0] two_waiting;
  logic         [Lines-1:0] pair_q;
  logic         [Lines-1:0] older_played_q;
  frame_count_t [Lines-1:0] older_frame_q;
  frame_count_t [Lines-1:0] younger_frame_q;
  logic         [Lines-1:0] second_play;
  logic         [Lines-1:0] place_reuse;

  for (genvar l = 0; l < Lines; l++) begin : g_pair
    logic [EntryWidth-1:0] older_place;
    logic [EntryWidth-1:0] younger_place;
    logic                  played_first;
    logic                  played_last;
    logic [    Frames-1:0] older_held;

    // Pick a waiting pair by the harness's arrival order
    always_comb begin
      two_waiting[l] = 1'b0;
      older_place    = '0;
      younger_place  = '0;
      for (int k = 0; k < Frames; k++) begin
        for (int m = 0; m < Frames; m++) begin
          if (k != m && held[l][k] && !stream[l][k] && held[l][m] && !stream[l][m] &&
              arrived_q[l][m][k]) begin
            two_waiting[l] = 1'b1;
            older_place    = EntryWidth'(k);
            younger_place  = EntryWidth'(m);
          end
        end
      end
    end

    assign played_first = merged_first && merged_play && merged_line == 1'(l);
    assign played_last = merged_beat.valid && merged_beat.last && merged_play &&
        merged_line == 1'(l);
    assign second_play[l] = pair_q[l] && older_played_q[l] && played_first &&
        played_frame[l] == younger_frame_q[l];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pair_q[l]          <= 1'b0;
        older_played_q[l]  <= 1'b0;
        older_frame_q[l]   <= '0;
        younger_frame_q[l] <= '0;
      end else if (two_waiting[l]) begin
        pair_q[l]          <= 1'b1;
        older_played_q[l]  <= 1'b0;
        older_frame_q[l]   <= entry_frame_q[l][older_place];
        younger_frame_q[l] <= entry_frame_q[l][younger_place];
      end else if (pair_q[l] && played_last && played_frame[l] == older_frame_q[l]) begin
        older_played_q[l] <= 1'b1;
      end
    end

    // A place whose last frame arrived after a frame that is still held is allocated again
    for (genvar m = 0; m < Frames; m++) begin : g_held
      assign older_held[m] = EntryWidth'(m) != place[l] && held[l][m] && arrived_q[l][place[l]][m];
    end

    assign place_reuse[l] = allocate[l] && |older_held;
  end

  kw_fv_cover reach_two_waiting (
      .clk   (clk),
      .enable(rst_n),
      .holds (|two_waiting)
  );

  kw_fv_cover reach_second_play (
      .clk   (clk),
      .enable(rst_n),
      .holds (|second_play)
  );

  kw_fv_cover reach_place_reuse (
      .clk   (clk),
      .enable(rst_n),
      .holds (|place_reuse)
  );
`endif

endmodule
