// Line arbiter properties

module kw_props_arbiter
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    localparam int unsigned NumberWidth = 32,
    localparam int unsigned Frames = CFG.line_buffer_frames,
    localparam int unsigned EntryWidth = kw_idx_w(Frames),
    localparam int unsigned IndexWidth = 7,
    localparam int unsigned RelativeWidth = 10,
    localparam int unsigned Window = CFG.sequence_window,
    localparam int unsigned Depth = CFG.line_buffer_beats,
    localparam int unsigned AddressWidth = kw_idx_w(Depth),
    localparam int unsigned FillWidth = AddressWidth + 1
) (
    clk,
    rst_n,
    line_beat,
    line_frame,
    line_finish,
    merged_beat,
    merged_frame,
    merged_line,
    merged_play,
    play_beat,
    take,
    play_start,
    preempt,
    dual,
    enable,
    tag,
    frame_tag,
    holder,
    holder_line,
    holder_play,
    holder_single,
    holder_judged,
    holder_merged,
    single_pass,
    judged_pass,
    pass_line,
    dual_start,
    play_finish,
    cut,
    cut_finish,
    port_held,
    abort_armed,
    abort,
    judge,
    judge_early,
    judge_number,
    judge_channel,
    verdict_new,
    verdict_duplicate,
    verdict_stale,
    clear,
    clear_channel,
    clear_number,
    allocate,
    place,
    space_ok,
    held,
    stream,
    preempted,
    older,
    written,
    numbered,
    unnumbered,
    overlong,
    errored,
    wait_entry,
    check,
    check_received,
    dropped,
    sequence_index,
    port_entry_valid,
    port_entry,
    port_index,
    play,
    play_entry,
    play_preempted,
    play_count,
    out_valid,
    out_index,
    sequence_passed,
    sequence_started,
    sequence_complete,
    last_offset,
    last_relative,
    byte_offset,
    byte_relative,
    write,
    write_pointer,
    read,
    read_address,
    read_address_q,
    start,
    resync,
    unseed_all,
    seeded,
    newest,
    marks,
    verdict_pending,
    verdict_channel,
    verdict_number,
    verdict_seed,
    verdict_ahead,
    verdict_inside
);

  `include "kw_types.svh"

  // Each property reads only a few fields of the beats and frame status.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned MarkWidth = kw_idx_w(Window);
  localparam int unsigned FrameCountWidth = 3;
  localparam int unsigned FrameBeats = CFG.line_buffer_beats < 96 ? CFG.line_buffer_beats : 96;

  typedef logic signed [NumberWidth-1:0] distance_t;
  typedef logic signed [RelativeWidth-1:0] relative_t;
  typedef logic [FrameCountWidth-1:0] frame_count_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [AddressWidth-1:0] address_t;
  typedef logic [FillWidth-1:0] fill_t;

  input logic clk;
  input logic rst_n;

  // Both lines from their kw_ingress
  input beat_t [Lines-1:0] line_beat;
  input frame_t [Lines-1:0] line_frame;
  input logic [Lines-1:0] line_finish;

  // Merged stream, its sources and its holder
  input beat_t merged_beat;
  input frame_t merged_frame;
  input logic merged_line;
  input logic merged_play;
  input beat_t [Lines-1:0] play_beat;
  input logic [Lines-1:0] take;
  input logic [Lines-1:0] play_start;
  input logic preempt;
  input logic [Lines-1:0] dual;
  input logic [Lines-1:0] enable;
  input logic [TagWidth-1:0] tag;
  input logic [TagWidth-1:0] frame_tag;
  input logic holder;
  input logic holder_line;
  input logic holder_play;
  input logic holder_single;
  input logic holder_judged;
  input logic holder_merged;
  input logic single_pass;
  input logic judged_pass;
  input logic pass_line;
  input logic dual_start;
  input logic play_finish;
  input logic cut;
  input logic cut_finish;
  input logic [Lines-1:0] port_held;
  input logic [Lines-1:0] abort_armed;
  input logic abort;

  // Verdicts and the window inputs
  input logic judge;
  input logic judge_early;
  input logic [NumberWidth-1:0] judge_number;
  input logic [FilterIndexWidth-1:0] judge_channel;
  input logic verdict_new;
  input logic verdict_duplicate;
  input logic verdict_stale;
  input logic clear;
  input logic [FilterIndexWidth-1:0] clear_channel;
  input logic [NumberWidth-1:0] clear_number;

  // Line units: frame places, buffer, frame at the port, player and sequence field reader
  input logic [Lines-1:0] allocate;
  input logic [Lines-1:0][EntryWidth-1:0] place;
  input logic [Lines-1:0] space_ok;
  input logic [Lines-1:0][Frames-1:0] held;
  input logic [Lines-1:0][Frames-1:0] stream;
  input logic [Lines-1:0][Frames-1:0] preempted;
  input logic [Lines-1:0][Frames-1:0][Frames-1:0] older;
  input index_t [Lines-1:0][Frames-1:0] written;
  input logic [Lines-1:0][Frames-1:0] numbered;
  input logic [Lines-1:0][Frames-1:0] unnumbered;
  input logic [Lines-1:0][Frames-1:0] overlong;
  input logic [Lines-1:0][Frames-1:0] errored;
  input logic [Lines-1:0][EntryWidth-1:0] wait_entry;
  input logic [Lines-1:0][Frames-1:0] check;
  input logic [Lines-1:0][Frames-1:0] check_received;
  input logic [Lines-1:0][Frames-1:0] dropped;
  input index_t [Lines-1:0][Frames-1:0] sequence_index;
  input logic [Lines-1:0] port_entry_valid;
  input logic [Lines-1:0][EntryWidth-1:0] port_entry;
  input index_t [Lines-1:0] port_index;
  input logic [Lines-1:0] play;
  input logic [Lines-1:0][EntryWidth-1:0] play_entry;
  input logic [Lines-1:0] play_preempted;
  input index_t [Lines-1:0] play_count;
  input logic [Lines-1:0] out_valid;
  input index_t [Lines-1:0] out_index;
  input logic [Lines-1:0] sequence_passed;
  input logic [Lines-1:0] sequence_started;
  input logic [Lines-1:0] sequence_complete;
  input relative_t [Lines-1:0] last_offset;
  input relative_t [Lines-1:0] last_relative;
  input relative_t [Lines-1:0][3:0] byte_offset;
  input relative_t [Lines-1:0][3:0] byte_relative;
  input logic [Lines-1:0] write;
  input logic [Lines-1:0][FillWidth-1:0] write_pointer;
  input logic [Lines-1:0] read;
  input logic [Lines-1:0][AddressWidth-1:0] read_address;
  input logic [Lines-1:0][AddressWidth-1:0] read_address_q;
  input logic [Lines-1:0][Frames-1:0][FillWidth-1:0] start;

  // Window registers
  input logic [CFG.filters-1:0] resync;
  input logic unseed_all;
  input logic [CFG.filters-1:0] seeded;
  input logic [CFG.filters-1:0][NumberWidth-1:0] newest;
  input logic [CFG.filters-1:0][Window-1:0] marks;
  input logic verdict_pending;
  input logic [FilterIndexWidth-1:0] verdict_channel;
  input logic [NumberWidth-1:0] verdict_number;
  input logic verdict_seed;
  input logic verdict_ahead;
  input logic verdict_inside;

  // Line inputs as kw_ingress presents them, which the arbiter proof assumes
  logic [Lines-1:0]      in_frame;
  logic [Lines-1:0][1:0] beats;
  logic [Lines-1:0]      started;

  for (genvar l = 0; l < Lines; l++) begin : g_line
    beat_t                        beat;
    logic                         in_frame_q;
    logic  [                 1:0] beats_q;
    logic                         started_q;
    logic                         settled_q;
    logic                         finished_q;
    logic                         verdict_q;
    logic  [FilterIndexWidth-1:0] channel_q;
    logic                         first_q;
    logic                         last_q;
    logic                         live;

    assign beat = line_beat[l];
    assign live = beat.start || (started_q && !finished_q && !beat.first);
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
            finished_q <= line_finish[l];
          end else begin
            beats_q    <= beats_q == 2'd2 ? beats_q : beats_q + 1'b1;
            started_q  <= started_q || beat.start;
            settled_q  <= settled_q || started_q;
            finished_q <= finished_q || line_finish[l];
          end
          if (started_q && !settled_q) begin
            verdict_q <= beat.verdict;
            channel_q <= beat.channel;
          end
        end
      end
    end

    a_line_first :
    assert property (@(posedge clk) disable iff (!rst_n) beat.first == !in_frame_q)
    else $error("kw_props_arbiter: line %0d first beat flag inside a frame, or none outside", l);

    a_line_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat.start |-> beat.valid && in_frame_q && beats_q == 2'd2 && !started_q)
    else $error("kw_props_arbiter: line %0d payload start before beat 2 or twice", l);

    a_line_verdict :
    assert property (@(posedge clk) disable iff (!rst_n) beat.valid && settled_q |->
        beat.verdict == verdict_q && beat.channel == channel_q)
    else $error("kw_props_arbiter: line %0d verdict or channel changed after the payload start", l);

    a_line_channel :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(beat.channel) < CFG.filters)
    else $error("kw_props_arbiter: line %0d channel %0d is no filter entry", l, beat.channel);

    a_line_finish :
    assert property (@(posedge clk) disable iff (!rst_n)
        line_finish[l] ? beat.valid && live : !(beat.valid && beat.last && live))
    else $error("kw_props_arbiter: line %0d payload end outside its payload, or missing", l);

    a_line_frame_status :
    assert property (@(posedge clk) disable iff (!rst_n)
        line_frame[l].start == first_q && line_frame[l].finish == last_q &&
        (!line_frame[l].fcs_error || line_frame[l].finish))
    else $error("kw_props_arbiter: line %0d frame status not one cycle after its beat", l);
  end

  // Number the frames at each port and the beats of each frame from 0, note the frame of each
  // buffer entry, and shadow every buffer address with the frame and beat written there. A played
  // beat is named by the shadow of the address it was read from.
  frame_count_t [Lines-1:0]             port_frame;
  frame_count_t [Lines-1:0]             port_frame_q;
  index_t       [Lines-1:0]             port_beat;
  index_t       [Lines-1:0]             port_beat_q;
  frame_count_t [Lines-1:0][Frames-1:0] entry_frame_q;
  frame_count_t [Lines-1:0][ Depth-1:0] shadow_frame_q;
  index_t       [Lines-1:0][ Depth-1:0] shadow_beat_q;
  frame_count_t [Lines-1:0]             played_frame_q;
  index_t       [Lines-1:0]             played_beat_q;
  logic         [Lines-1:0]             late_q;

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
      end else begin
        port_frame_q[l] <= port_frame[l];
        if (line_beat[l].valid) port_beat_q[l] <= port_beat[l] + 1'b1;
        if (allocate[l]) entry_frame_q[l][place[l]] <= port_frame[l];
      end
    end

    // The shadow, like the buffer, is not reset
    always_ff @(posedge clk) begin
      if (write[l]) begin
        shadow_frame_q[l][write_pointer[l][AddressWidth-1:0]] <= port_frame[l];
        shadow_beat_q[l][write_pointer[l][AddressWidth-1:0]]  <= port_beat[l];
      end
      if (read[l]) begin
        played_frame_q[l] <= shadow_frame_q[l][read_address[l]];
        played_beat_q[l]  <= shadow_beat_q[l][read_address[l]];
      end
    end

    // Note the beats after beat 5 of a frame
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) late_q[l] <= 1'b0;
      else if (line_beat[l].valid) late_q[l] <= (late_q[l] && !port_first) || port_beat[l] == 5;
    end

    // The payload starts by byte 86, in beat 5 at the latest
    a_line_start_early :
    assert property (@(posedge clk) disable iff (!rst_n) line_beat[l].start |-> !late_q[l])
    else $error("kw_props_arbiter: line %0d payload start after beat 5", l);
  end

  // Note by place which held frames of a line arrived before which, and which frames were
  // preempted, both from the allocations and preemptions that the arbiter makes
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
    assign cut_now = holder && holder_line == 1'(l) && preempt;

    for (genvar k = 0; k < Frames; k++) begin : g_place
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
  assign merged_frame_number = merged_play ? played_frame_q[merged_line] : port_frame[merged_line];
  assign merged_beat_number = merged_play ? played_beat_q[merged_line] : port_beat[merged_line];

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

  // At most one frame enters the merged stream at an edge
  a_merged_one_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(&take) && !(|take && |play_start) && !(&play_start))
  else $error("kw_props_arbiter: two frames enter the merged stream at one edge");

  // A frame is preempted at most once: a holder preempted before is never preempted again
  a_preempted_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      preempt |-> !cut_before_q[holder_line][holder_place[holder_line]])
  else $error("kw_props_arbiter: line %0d frame preempted a second time", holder_line);

  // A one-beat frame never preempts: it enters the merged stream only while the stream is free
  a_runt_never_preempts :
  assert property (@(posedge clk) disable iff (!rst_n)
      merged_first && merged_beat.last && !merged_play |-> !holder || abort)
  else $error("kw_props_arbiter: line %0d one-beat frame preempted the holder", merged_line);

  // A play of a frame preempted before starts only in a cycle in which the line asks the window
  // about its number, and the window does not find that number received
  for (genvar l = 0; l < Lines; l++) begin : g_preempted_play
    logic [EntryWidth-1:0] chosen;

    assign chosen = wait_entry[l];

    a_preempted_play_checked :
    assert property (@(posedge clk) disable iff (!rst_n)
        play_start[l] && cut_before_q[l][chosen] |-> check[l][chosen] && !check_received[l][chosen])
    else $error("kw_props_arbiter: line %0d played place %0d unchecked", l, chosen);
  end

  // A place is allocated only while it is free, and a first beat taken under the two-line rules
  // gets a place when one was free in the cycle before and the beats left room for a frame of the
  // longest size
  for (genvar l = 0; l < Lines; l++) begin : g_place_free
    logic wants;

    assign wants = line_beat[l].valid && line_beat[l].first && !line_beat[l].last && enable[l] &&
        dual[l];

    a_line_place_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!allocate[l] || !held[l][place[l]]) &&
        (!(wants && free_before_q[l] && room_before_q[l]) || allocate[l]))
    else
      $error(
          "kw_props_arbiter: line %0d place %0d allocated while held, or none given", l, place[l]
      );
  end

  // The merged beat is the beat of the line and source that the arbiter names
  beat_t named_beat;

  assign named_beat = merged_play ? play_beat[merged_line] : line_beat[merged_line];

  a_merged_beat_named :
  assert property (@(posedge clk) disable iff (!rst_n) merged_beat.valid |->
      named_beat.valid && named_beat.data == merged_beat.data &&
      named_beat.first == merged_beat.first && (named_beat.last || cut) == merged_beat.last)
  else $error("kw_props_arbiter: the merged beat is not the beat of its named source");

  // A two-line frame is cut only at its last beat of the longest size
  a_cut_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n) cut |->
      merged_beat.valid && !holder_single && !named_beat.last &&
      merged_beat_number == index_t'(FrameBeats - 1))
  else $error("kw_props_arbiter: merged beat %0d cut", merged_beat_number);

  // A merged first beat is beat 0 of its frame, and every later merged beat continues the open
  // merged frame with the next beat of the same frame of the same line
  a_merged_beat_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) merged_beat.valid |->
      (merged_beat.first ? merged_beat_number == '0 :
       beats_open_q && merged_line == open_line_q && merged_frame_number == open_frame_q &&
       merged_beat_number == open_beat_q + 1'b1))
  else
    $error(
        "kw_props_arbiter: merged beat %0d of frame %0d of line %0d breaks the merged frame",
        merged_beat_number,
        merged_frame_number,
        merged_line
    );

  // The merged tag steps with every merged first beat, and the frame tag follows it
  a_merged_tag_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag == merged_tag_q && (merged_seen_q || merged_tag_q == '1) &&
      frame_tag == (merged_seen_q ? merged_tag_q : merged_tag_q + 1'b1))
  else $error("kw_props_arbiter: merged tag %0d does not count the merged frames", tag);

  // One start and then one finish per merged frame, never the status of two frames at one edge
  a_merged_status_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(merged_frame.start && status_open_q) &&
      !(merged_frame.finish && !merged_frame.start && !status_open_q))
  else $error("kw_props_arbiter: merged frame status out of order");

  a_merged_status_once :
  assert property (@(posedge clk) disable iff (!rst_n) merged_frame.start |-> !status_done_q)
  else $error("kw_props_arbiter: a second frame start for one merged frame");

  // The status names the latest merged frame, and its finish keeps the tag of its start
  a_merged_status_of_latest :
  assert property (@(posedge clk) disable iff (!rst_n)
      merged_frame.start || merged_frame.finish |->
      merged_seen_q && merged_frame.tag == merged_tag_q)
  else $error("kw_props_arbiter: merged frame status for another frame than the latest");

  a_merged_status_tag_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      merged_frame.finish && !merged_frame.start |-> merged_frame.tag == status_tag_q)
  else $error("kw_props_arbiter: merged frame finish with another tag than its start");

  a_merged_finish_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n) merged_frame.finish |-> merged_last_q)
  else $error("kw_props_arbiter: merged frame finish without a merged beat before it");

  // Window inputs as the arbiter drives them, which the window proof assumes
  logic                        judge_new;
  logic                        judge_q;
  logic                        judge_before_q;
  logic [     NumberWidth-1:0] number_q;
  logic                        latest_new_q;
  logic [FilterIndexWidth-1:0] latest_channel_q;
  logic [     NumberWidth-1:0] latest_number_q;

  assign judge_new = judge && verdict_new;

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
        latest_new_q     <= verdict_new;
        latest_channel_q <= judge_channel;
        latest_number_q  <= judge_number;
      end
    end
  end

  a_window_judge_apart :
  assert property (@(posedge clk) disable iff (!rst_n) judge |-> !judge_q)
  else $error("kw_props_arbiter: verdicts in two cycles in a row");

  a_window_early_apart :
  assert property (@(posedge clk) disable iff (!rst_n) judge && judge_early |-> !judge_before_q)
  else $error("kw_props_arbiter: a number judged a beat early two cycles after a verdict");

  a_window_early_number :
  assert property (@(posedge clk) disable iff (!rst_n) judge && judge_early |->
      judge_number == number_q)
  else
    $error("kw_props_arbiter: number %0d judged a beat early was not there before", judge_number);

  a_window_clear_after_new :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> latest_new_q)
  else $error("kw_props_arbiter: a mark clear while the latest verdict is not new");

  a_window_clear_number :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_channel == latest_channel_q && clear_number == latest_number_q)
  else $error("kw_props_arbiter: the clear names %0d, not the latest judged number", clear_number);

  // Invariants of the arbiter proof's induction, by line
  for (genvar l = 0; l < Lines; l++) begin : g_invariant
    logic   [IndexWidth-1:0] port_beats;
    logic   [    Frames-1:0] port_newest;
    logic   [    Frames-1:0] in_stream;
    logic   [           3:0] bytes_ok;
    index_t                  port_written;

    assign port_beats   = port_index[l] >= IndexWidth'(2) ? IndexWidth'(2) : port_index[l];
    assign port_written = written[l][port_entry[l]];
    assign in_stream    = held[l] & stream[l];

    a_line_player_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        play[l] == (holder && holder_play && holder_line == 1'(l)) && (!out_valid[l] || play[l]))
    else $error("kw_props_arbiter: line %0d player and merge holder disagree", l);

    a_line_player_entry :
    assert property (@(posedge clk) disable iff (!rst_n) play[l] |->
        held[l][play_entry[l]] && stream[l][play_entry[l]])
    else $error("kw_props_arbiter: line %0d plays entry %0d, which is not held", l, play_entry[l]);

    a_line_player_count :
    assert property (@(posedge clk) disable iff (!rst_n) play[l] |->
        play_count[l] != '0 && play_count[l] <= written[l][play_entry[l]] &&
        (!out_valid[l] || out_index[l] + 1'b1 == play_count[l]))
    else $error("kw_props_arbiter: line %0d player reads past the written beats", l);

    a_line_port_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        (port_index[l] == '1 || port_beat_q[l] == port_index[l]) &&
        IndexWidth'(beats[l]) == port_beats && started[l] == sequence_started[l] &&
        (!started[l] || port_index[l] >= IndexWidth'(3)) &&
        !(port_held[l] && numbered[l][port_entry[l]] && !sequence_passed[l]))
    else $error("kw_props_arbiter: line %0d port beat count or payload start differs", l);

    for (genvar k = 0; k < Frames; k++) begin : g_entry
      assign port_newest[k] = EntryWidth'(k) == port_entry[l] || !held[l][k] ||
          arrived_q[l][port_entry[l]][k];

      // An entry known to have ended errored is in the stream, because a waiting one is dropped
      // at once
      a_line_entry_sizes :
      assert property (@(posedge clk) disable iff (!rst_n)
          (!held[l][k] || (written[l][k] != '0 && written[l][k] <= IndexWidth'(FrameBeats) &&
                           (!overlong[l][k] || written[l][k] == IndexWidth'(FrameBeats)))) &&
          (!numbered[l][k] ||
           (sequence_index[l][k] >= IndexWidth'(3) && sequence_index[l][k] <= written[l][k])) &&
          !(held[l][k] && errored[l][k] && !stream[l][k]))
      else $error("kw_props_arbiter: line %0d entry %0d size, sequence or error wrong", l, k);

      // Of two held places exactly one arrived first, its first beat lies further behind the
      // write pointer, and the line's order structure agrees. A held place in the stream is the
      // place of the holder, unless the holder passed through and was judged, or it is the only
      // held place, with the longest size written, after a cut there.
      for (genvar m = 0; m < Frames; m++) begin : g_other
        if (k != m) begin : g_pair
          a_line_places :
          assert property (@(posedge clk) disable iff (!rst_n) held[l][k] && held[l][m] |->
              arrived_q[l][k][m] != arrived_q[l][m][k] && older[l][k][m] == arrived_q[l][k][m] &&
              (!arrived_q[l][k][m] || behind[l][m] > behind[l][k]))
          else
            $error("kw_props_arbiter: line %0d places %0d and %0d out of arrival order", l, k, m);
        end
      end

      a_line_places :
      assert property (@(posedge clk) disable iff (!rst_n)
          !arrived_q[l][k][k] && !older[l][k][k] &&
          (!(held[l][k] && stream[l][k]) ||
           (holder && holder_line == 1'(l) && holder_place[l] == EntryWidth'(k) &&
            (holder_play || !holder_judged)) ||
           (port_held[l] && port_entry[l] == EntryWidth'(k) && held[l] == Frames'(1) << k &&
            written[l][k] == IndexWidth'(FrameBeats))))
      else $error("kw_props_arbiter: line %0d place %0d out of order or in the stream alone", l, k);

      // The preempted bit of a held place is the note of its preemption
      a_line_preempted :
      assert property (@(posedge clk) disable iff (!rst_n) held[l][k] |->
          preempted[l][k] == cut_before_q[l][k])
      else $error("kw_props_arbiter: line %0d place %0d preempted bit differs", l, k);

      // A held frame without a number is the frame at its port. Past its sequence beat it is
      // known to have no channel and passes through.
      a_line_number_at_port :
      assert property (@(posedge clk) disable iff (!rst_n) held[l][k] && !numbered[l][k] |->
          port_held[l] && port_entry[l] == EntryWidth'(k) &&
          (!sequence_passed[l] ||
           (unnumbered[l][k] && stream[l][k] && !(play[l] && play_entry[l] == EntryWidth'(k)))))
      else $error("kw_props_arbiter: line %0d place %0d without a number away from its port", l, k);
    end

    // The sequence beat of a frame whose payload has started comes before beat 23, and a held
    // frame at the port is past the longest size only after its beat of that size
    relative_t sequence_beats;

    assign sequence_beats = last_relative[l] >>> 4;

    a_line_sequence_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        late_q[l] == (port_index[l] >= IndexWidth'(6)) &&
        (!(sequence_started[l] && !sequence_passed[l]) ||
         relative_t'(port_index[l]) + sequence_beats <= 10'sd22) &&
        (!(port_held[l] && overlong[l][port_entry[l]]) || port_index[l] > IndexWidth'(FrameBeats)))
    else $error("kw_props_arbiter: line %0d sequence beat past beat 22 or early overlong", l);

    // A play keeps the preempted bit of its frame
    a_line_preempted :
    assert property (@(posedge clk) disable iff (!rst_n) play[l] |->
        play_preempted[l] == preempted[l][play_entry[l]])
    else $error("kw_props_arbiter: line %0d play lost the preempted bit of its frame", l);

    a_line_port_entry :
    assert property (@(posedge clk) disable iff (!rst_n) port_entry_valid[l] |->
        in_frame[l] && held[l][port_entry[l]] &&
        (overlong[l][port_entry[l]] ?
             port_written == IndexWidth'(FrameBeats) &&
             port_index[l] == IndexWidth'(FrameBeats + 1) :
             port_written == port_index[l] && port_index[l] <= IndexWidth'(FrameBeats)))
    else $error("kw_props_arbiter: line %0d entry of the port frame out of step", l);

    // The port follows its held frame, the newest held, past the longest size, and a play is
    // armed for a drop only on its first beat, while the port frame has every beat written and
    // goes on
    a_line_port_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!port_entry_valid[l] || port_held[l]) &&
        (!port_held[l] || (in_frame[l] && held[l][port_entry[l]] && &port_newest &&
                           (port_entry_valid[l] || overlong[l][port_entry[l]]))))
    else $error("kw_props_arbiter: line %0d port frame lost its held entry", l);

    a_line_abort_armed :
    assert property (@(posedge clk) disable iff (!rst_n) abort_armed[l] |->
        play[l] && out_valid[l] && out_index[l] == '0 && port_entry_valid[l] &&
        port_entry[l] == play_entry[l] && port_written == IndexWidth'(FrameBeats) &&
        !overlong[l][port_entry[l]])
    else $error("kw_props_arbiter: line %0d armed a play drop outside its first beat", l);

    // At most one held place is in the stream, and the registered room names a free place unless
    // a frame was allocated in the cycle before
    a_line_places :
    assert property (@(posedge clk) disable iff (!rst_n)
        (in_stream & (in_stream - 1'b1)) == '0 &&
        (!space_ok[l] || in_frame[l] || !held[l][place[l]]))
    else $error("kw_props_arbiter: line %0d room names held place %0d", l, place[l]);

    for (genvar j = 0; j < 4; j++) begin : g_byte
      relative_t offset_gap;
      relative_t relative_gap;

      assign offset_gap = last_offset[l] - byte_offset[l][j];
      assign relative_gap = last_relative[l] - byte_relative[l][j];
      assign bytes_ok[j] = offset_gap >= 0 && offset_gap <= 7 &&
          (!sequence_started[l] || (relative_gap >= 0 && relative_gap <= 7));
    end

    a_line_sequence_reader :
    assert property (@(posedge clk) disable iff (!rst_n)
        &bytes_ok && last_offset[l] >= 0 && last_offset[l] <= 10'sd262 &&
        (!sequence_complete[l] || sequence_started[l]) &&
        (!(sequence_started[l] && !sequence_complete[l]) || last_relative[l] >= 0) &&
        (!(sequence_complete[l] && !sequence_passed[l]) ||
         (last_relative[l] >= -10'sd16 && last_relative[l] <= -10'sd1)))
    else $error("kw_props_arbiter: line %0d sequence field reader out of step", l);
  end

  // The frames of one line enter the merged stream in the order in which they arrived. A first
  // beat at the port enters only while no frame of its line waits, and a play starts from the
  // oldest waiting frame that is not dropped at that edge.
  for (genvar l = 0; l < Lines; l++) begin : g_order
    logic [Frames-1:0] older_waiting;

    for (genvar k = 0; k < Frames; k++) begin : g_entry
      assign older_waiting[k] = EntryWidth'(k) != wait_entry[l] && held[l][k] && !stream[l][k] &&
          !dropped[l][k] && arrived_q[l][wait_entry[l]][k];
    end

    a_line_arrival_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(take[l] && |(held[l] & ~stream[l])) && !(play_start[l] && |older_waiting))
    else $error("kw_props_arbiter: line %0d frame entered ahead of an older waiting frame", l);
  end

  // Invariants of the arbiter proof's induction, for the buffers
  for (genvar l = 0; l < Lines; l++) begin : g_buffer
    logic [EntryWidth-1:0] entry;
    logic [EntryWidth-1:0] played;
    logic [    Frames-1:0] past;
    logic [    Frames-1:0] room;
    logic [    Frames-1:0] frame_room;

    assign entry  = port_entry[l];
    assign played = play_entry[l];

    for (genvar k = 0; k < Frames; k++) begin : g_entry
      assign past[k] = !held[l][k] ||
          (FillWidth'(written[l][k]) <= behind[l][k] && behind[l][k] <= FillWidth'(Depth));
      assign room[k] = EntryWidth'(k) == entry || !held[l][k] ||
          32'(behind[l][k]) + FrameBeats - 32'(written[l][entry]) <= Depth;
      assign frame_room[k] = !held[l][k] || 32'(behind[l][k]) + FrameBeats <= Depth;

      // Every written beat of a held entry is the beat of its frame at its offset
      for (genvar a = 0; a < Depth; a++) begin : g_address
        address_t offset;

        assign offset = address_t'(a) - start[l][k][AddressWidth-1:0];

        a_line_buffer_shadow :
        assert property (@(posedge clk) disable iff (!rst_n)
            held[l][k] && 32'(offset) < 32'(written[l][k]) |->
            shadow_frame_q[l][a] == entry_frame_q[l][k] &&
            shadow_beat_q[l][a] == IndexWidth'(offset))
        else
          $error(
              "kw_props_arbiter: line %0d address %0d holds another beat than entry %0d wrote",
              l,
              a,
              k
          );
      end

      // Held entries lie one after the other behind the write pointer, each older one ending
      // before the next one starts
      for (genvar m = 0; m < Frames; m++) begin : g_other
        if (k != m) begin : g_pair
          a_line_buffer_ranges :
          assert property (@(posedge clk) disable iff (!rst_n) held[l][k] && held[l][m] |->
              behind[l][k] != behind[l][m] &&
              (behind[l][k] < behind[l][m] ||
               behind[l][k] - behind[l][m] >= FillWidth'(written[l][k])))
          else $error("kw_props_arbiter: line %0d entries %0d and %0d overlap", l, k, m);
        end
      end
    end

    a_line_buffer_writer :
    assert property (@(posedge clk) disable iff (!rst_n)
        &past && (!space_ok[l] || in_frame[l] || &frame_room) &&
        (!port_entry_valid[l] ||
         (entry_frame_q[l][entry] == port_frame_q[l] &&
          behind[l][entry] == FillWidth'(written[l][entry]) && (overlong[l][entry] || &room))))
    else $error("kw_props_arbiter: line %0d write pointer out of step or without room", l);

    a_line_buffer_reader :
    assert property (@(posedge clk) disable iff (!rst_n) play[l] |->
        read_address_q[l] == start[l][played][AddressWidth-1:0] + AddressWidth'(play_count[l]) &&
        (!out_valid[l] ||
         (played_frame_q[l] == entry_frame_q[l][played] && played_beat_q[l] == out_index[l])))
    else $error("kw_props_arbiter: line %0d player reads another address than its count", l);
  end

  // Invariants of the arbiter proof's induction, for the holder
  logic         [EntryWidth-1:0] holder_entry;
  frame_count_t                  holder_frame;
  logic                          sequence_behind;
  logic                          status_start;
  logic                          status_finish;
  logic                          status_expected;
  frame_t                        pass_status;

  assign holder_entry = play_entry[holder_line];
  assign holder_frame = holder_play ? entry_frame_q[holder_line][holder_entry] :
      port_frame_q[holder_line];
  assign sequence_behind = play[holder_line] ?
      play_count[holder_line] > sequence_index[holder_line][holder_entry] &&
      numbered[holder_line][holder_entry] : sequence_passed[holder_line];
  assign pass_status = line_frame[pass_line];
  assign status_start = (single_pass && pass_status.start) || dual_start;
  assign status_finish = ((single_pass || judged_pass) && pass_status.finish) || play_finish ||
      cut_finish;
  assign status_expected = (holder && holder_single && !status_start) ||
      (holder && !holder_single && holder_judged && !dual_start) ||
      (status_finish && !status_start);

  // An unjudged two-line holder has its place held and in the stream. When it passes through,
  // that is the place at the port, it has not been preempted before and no frame of its line
  // waits. A single-line holder's line holds no place.
  a_holder_place_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!(holder && !holder_single && !holder_judged) ||
       (held[holder_line][holder_place[holder_line]] &&
        stream[holder_line][holder_place[holder_line]] &&
        (holder_play ||
         (port_held[holder_line] && !cut_before_q[holder_line][holder_place[holder_line]])))) &&
      !(holder && !holder_play && (held[holder_line] & ~stream[holder_line]) != '0) &&
      !(holder && holder_single && held[holder_line] != '0))
  else $error("kw_props_arbiter: line %0d holder without its place", holder_line);

  a_holder_single_passes :
  assert property (@(posedge clk) disable iff (!rst_n) holder && holder_single |->
      !holder_play && !holder_judged)
  else $error("kw_props_arbiter: a single-line frame played or judged");

  a_merged_seen_before :
  assert property (@(posedge clk) disable iff (!rst_n) holder || |held |-> merged_seen_q)
  else $error("kw_props_arbiter: a frame holds or waits before any merged first beat");

  a_holder_frame_open :
  assert property (@(posedge clk) disable iff (!rst_n) holder && (holder_merged || !holder_play) |->
      beats_open_q && open_line_q == holder_line && open_frame_q == holder_frame &&
      (holder_play || in_frame[holder_line]) && holder_merged &&
      (holder_play ?
           play_count[holder_line] == open_beat_q + 1'b1 + IndexWidth'(out_valid[holder_line]) :
           port_beat_q[holder_line] == open_beat_q + 1'b1))
  else $error("kw_props_arbiter: the open merged frame is not the holder's frame");

  a_holder_play_first :
  assert property (@(posedge clk) disable iff (!rst_n) holder && holder_play && !holder_merged |->
      out_valid[holder_line] && out_index[holder_line] == '0)
  else $error("kw_props_arbiter: a play holds the stream without its first beat");

  a_status_follows_holder :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_open_q == status_expected && (!status_open_q || status_tag_q == merged_tag_q))
  else $error("kw_props_arbiter: merged frame status open without a frame that shows it");

  // The finish of a frame cut at the longest size follows the cut, after which the stream is free
  a_status_cut_after_holder :
  assert property (@(posedge clk) disable iff (!rst_n) cut_finish |-> !holder)
  else $error("kw_props_arbiter: a cut frame finishes while a frame holds the stream");

  a_status_done_after_holder :
  assert property (@(posedge clk) disable iff (!rst_n) holder && holder_merged |-> !status_done_q)
  else $error("kw_props_arbiter: the holder's frame already has a finish");

  a_holder_judged_once :
  assert property (@(posedge clk) disable iff (!rst_n) holder && holder_judged |-> sequence_behind)
  else $error("kw_props_arbiter: a frame judged new can meet its sequence beat again");

  a_holder_judged_latest :
  assert property (@(posedge clk) disable iff (!rst_n) holder && holder_judged |-> latest_new_q)
  else $error("kw_props_arbiter: a frame judged new holds without the latest verdict new");

  // Properties of the window proof: every judged sequence beat gets exactly one verdict
  a_window_one_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {verdict_new, verdict_duplicate, verdict_stale}
  ) && judge == (verdict_new || verdict_duplicate || verdict_stale))
  else $error("kw_props_arbiter: a judged sequence beat without exactly one verdict");

  // Follow each channel's window by the verdict table. A verdict is applied at the edge after its
  // verdict edge, and a resync at that edge wins over it.
  logic [CFG.filters-1:0]                  seeded_q;
  logic [CFG.filters-1:0][NumberWidth-1:0] newest_q;
  logic [CFG.filters-1:0]                  pending_q;
  logic [CFG.filters-1:0]                  pending_seed_q;
  logic [CFG.filters-1:0]                  pending_ahead_q;
  logic [CFG.filters-1:0][NumberWidth-1:0] pending_number_q;
  logic [CFG.filters-1:0]                  window_seeded;
  logic [CFG.filters-1:0][NumberWidth-1:0] window_newest;
  logic [CFG.filters-1:0]                  unseed;

  for (genvar c = 0; c < CFG.filters; c++) begin : g_window
    logic      on_channel;
    distance_t judge_distance;

    assign on_channel = judge_channel == FilterIndexWidth'(c);
    assign unseed[c] = resync[c] || unseed_all;
    assign judge_distance = distance_t'(judge_number - newest_q[c]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seeded_q[c]         <= 1'b0;
        newest_q[c]         <= '0;
        pending_q[c]        <= 1'b0;
        pending_seed_q[c]   <= 1'b0;
        pending_ahead_q[c]  <= 1'b0;
        pending_number_q[c] <= '0;
      end else begin
        pending_q[c] <= judge_new && on_channel;
        if (judge && on_channel) begin
          pending_seed_q[c]   <= !seeded_q[c];
          pending_ahead_q[c]  <= seeded_q[c] && judge_distance > 0;
          pending_number_q[c] <= judge_number;
        end
        seeded_q[c] <= !unseed[c] && (seeded_q[c] || (pending_q[c] && pending_seed_q[c]));
        if (pending_q[c] && (pending_seed_q[c] || pending_ahead_q[c])) begin
          newest_q[c] <= pending_number_q[c];
        end
      end
    end

    assign window_seeded[c] = seeded_q[c] || (pending_q[c] && pending_seed_q[c]);
    assign window_newest[c] = pending_q[c] && (pending_seed_q[c] || pending_ahead_q[c]) ?
        pending_number_q[c] : newest_q[c];

    a_window_follows_verdicts :
    assert property (@(posedge clk) disable iff (!rst_n)
        seeded_q[c] == seeded[c] && (!seeded_q[c] || newest_q[c] == newest[c]))
    else
      $error(
          "kw_props_arbiter: channel %0d shows newest %0d, the verdicts left %0d",
          c,
          newest[c],
          newest_q[c]
      );

    a_window_pending_verdict :
    assert property (@(posedge clk) disable iff (!rst_n)
        pending_q[c] == (verdict_pending && verdict_channel == FilterIndexWidth'(c)) &&
        (!pending_q[c] || (verdict_number == pending_number_q[c] &&
                           verdict_seed == pending_seed_q[c] &&
                           verdict_ahead == pending_ahead_q[c] &&
                           verdict_inside == !(pending_seed_q[c] || pending_ahead_q[c]))))
    else $error("kw_props_arbiter: channel %0d registered verdict differs from the table", c);
  end

  // The latest number, when judged new, stays inside its window until the next verdict
  distance_t latest_distance;

  assign latest_distance = distance_t'(latest_number_q - window_newest[latest_channel_q]);

  a_window_latest_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      latest_new_q && window_seeded[latest_channel_q] |->
      latest_distance <= 0 && latest_distance > -distance_t'(Window))
  else $error("kw_props_arbiter: number %0d judged new left the window", latest_number_q);

  // Hold every number judged new, by its mark position, until it leaves the window, its mark is
  // cleared or its channel is unseeded
  logic [  MarkWidth-1:0] judge_position;
  logic [CFG.filters-1:0] repeated;

  assign judge_position = judge_number[MarkWidth-1:0];

  for (genvar c = 0; c < CFG.filters; c++) begin : g_channel
    logic [Window-1:0]                  held_q;
    logic [Window-1:0][NumberWidth-1:0] held_number_q;

    assign repeated[c] = held_q[judge_position] && held_number_q[judge_position] == judge_number;

    for (genvar p = 0; p < Window; p++) begin : g_position
      distance_t distance;
      logic      in_window;
      logic      judged;
      logic      cleared;

      assign distance = distance_t'(held_number_q[p] - window_newest[c]);
      assign in_window = window_seeded[c] && distance <= 0 && distance > -distance_t'(Window);
      assign judged = judge_new && judge_channel == FilterIndexWidth'(c) &&
          judge_position == MarkWidth'(p);
      assign cleared = clear && clear_channel == FilterIndexWidth'(c) &&
          clear_number == held_number_q[p];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_q[p]        <= 1'b0;
          held_number_q[p] <= '0;
        end else if (unseed[c]) begin
          held_q[p] <= 1'b0;
        end else if (judged) begin
          held_q[p]        <= 1'b1;
          held_number_q[p] <= judge_number;
        end else if (!in_window || cleared) begin
          held_q[p] <= 1'b0;
        end
      end

      a_window_held_marked :
      assert property (@(posedge clk) disable iff (!rst_n) held_q[p] && in_window |->
          marks[c][p] || (pending_q[c] && pending_number_q[c] == held_number_q[p]))
      else $error("kw_props_arbiter: channel %0d lost the mark of number %0d", c, held_number_q[p]);
    end
  end

  // Each number inside a channel's window is judged new at most once
  a_new_at_most_once :
  assert property (@(posedge clk) disable iff (!rst_n) judge_new |-> !repeated[judge_channel])
  else
    $error(
        "kw_props_arbiter: number %0d of channel %0d judged new twice", judge_number, judge_channel
    );

  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind kw_arbiter kw_props_arbiter #(
    .CFG(CFG)
) u_props_arbiter (
    .clk(clk),
    .rst_n(rst_n),
    .line_beat(line_beat),
    .line_frame(line_frame),
    .line_finish({line_end[1].finish, line_end[0].finish}),
    .merged_beat(beat_o),
    .merged_frame(frame_o),
    .merged_line(merged_line),
    .merged_play(merged_play),
    .play_beat(play_beat),
    .take(take),
    .play_start(play_start),
    .preempt(|preempt),
    .dual(dual),
    .enable(acfg_i.enable),
    .tag(tag_q),
    .frame_tag(frame_tag_q),
    .holder(holder_q),
    .holder_line(holder_line_q),
    .holder_play(holder_play_q),
    .holder_single(holder_single_q),
    .holder_judged(holder_judged_q),
    .holder_merged(holder_merged_q),
    .single_pass(single_pass_q),
    .judged_pass(judged_pass_q),
    .pass_line(pass_line_q),
    .dual_start(dual_start_q),
    .play_finish(play_finish_q),
    .cut(cut),
    .cut_finish(cut_finish_q),
    .port_held({g_line[1].u_line.port_held_q, g_line[0].u_line.port_held_q}),
    .abort_armed({g_line[1].u_line.abort_armed_q, g_line[0].u_line.abort_armed_q}),
    .abort(abort),
    .judge(judge),
    .judge_early(judge_early),
    .judge_number(judge_number),
    .judge_channel(merged_beat.channel),
    .verdict_new(verdict_new),
    .verdict_duplicate(verdict_duplicate),
    .verdict_stale(verdict_stale),
    .clear(clear),
    .clear_channel(judged_channel_q),
    .clear_number(judged_number_q),
    .allocate({g_line[1].u_line.allocate, g_line[0].u_line.allocate}),
    .place({g_line[1].u_line.free_entry_q, g_line[0].u_line.free_entry_q}),
    .space_ok(space_ok),
    .held({g_line[1].u_line.held_q, g_line[0].u_line.held_q}),
    .stream({g_line[1].u_line.stream_q, g_line[0].u_line.stream_q}),
    .preempted({g_line[1].u_line.preempted_q, g_line[0].u_line.preempted_q}),
    .older({g_line[1].u_line.older_q, g_line[0].u_line.older_q}),
    .written({g_line[1].u_line.written_q, g_line[0].u_line.written_q}),
    .numbered({g_line[1].u_line.numbered_q, g_line[0].u_line.numbered_q}),
    .unnumbered({g_line[1].u_line.unnumbered_q, g_line[0].u_line.unnumbered_q}),
    .overlong({g_line[1].u_line.overlong_q, g_line[0].u_line.overlong_q}),
    .errored({g_line[1].u_line.errored_q, g_line[0].u_line.errored_q}),
    .wait_entry({g_line[1].u_line.wait_entry, g_line[0].u_line.wait_entry}),
    .check(received_check),
    .check_received(check_duplicate | check_stale),
    .dropped({g_line[1].u_line.release_entry, g_line[0].u_line.release_entry}),
    .sequence_index({g_line[1].u_line.sequence_index_q, g_line[0].u_line.sequence_index_q}),
    .port_entry_valid({g_line[1].u_line.port_entry_valid_q, g_line[0].u_line.port_entry_valid_q}),
    .port_entry({g_line[1].u_line.port_entry_q, g_line[0].u_line.port_entry_q}),
    .port_index({g_line[1].u_line.port_index_q, g_line[0].u_line.port_index_q}),
    .play({g_line[1].u_line.play_q, g_line[0].u_line.play_q}),
    .play_entry({g_line[1].u_line.play_entry_q, g_line[0].u_line.play_entry_q}),
    .play_preempted({g_line[1].u_line.play_preempted_q, g_line[0].u_line.play_preempted_q}),
    .play_count({g_line[1].u_line.play_count_q, g_line[0].u_line.play_count_q}),
    .out_valid({g_line[1].u_line.out_valid_q, g_line[0].u_line.out_valid_q}),
    .out_index({g_line[1].u_line.out_index_q, g_line[0].u_line.out_index_q}),
    .sequence_passed({g_line[1].u_line.sequence_passed, g_line[0].u_line.sequence_passed}),
    .sequence_started({
      g_line[1].u_line.u_sequence.started_q, g_line[0].u_line.u_sequence.started_q
    }),
    .sequence_complete({
      g_line[1].u_line.u_sequence.complete_q, g_line[0].u_line.u_sequence.complete_q
    }),
    .last_offset({
      g_line[1].u_line.u_sequence.last_offset_q, g_line[0].u_line.u_sequence.last_offset_q
    }),
    .last_relative({
      g_line[1].u_line.u_sequence.last_relative_q, g_line[0].u_line.u_sequence.last_relative_q
    }),
    .byte_offset({
      g_line[1].u_line.u_sequence.byte_offset_q, g_line[0].u_line.u_sequence.byte_offset_q
    }),
    .byte_relative({
      g_line[1].u_line.u_sequence.byte_relative_q, g_line[0].u_line.u_sequence.byte_relative_q
    }),
    .write({g_line[1].u_line.write, g_line[0].u_line.write}),
    .write_pointer({g_line[1].u_line.write_pointer_q, g_line[0].u_line.write_pointer_q}),
    .read({g_line[1].u_line.read, g_line[0].u_line.read}),
    .read_address({g_line[1].u_line.read_address, g_line[0].u_line.read_address}),
    .read_address_q({g_line[1].u_line.read_address_q, g_line[0].u_line.read_address_q}),
    .start({g_line[1].u_line.start_q, g_line[0].u_line.start_q}),
    .resync(u_window.resync_i),
    .unseed_all(u_window.unseed_all_i),
    .seeded(u_window.seeded_q),
    .newest(u_window.newest_q),
    .marks(u_window.marks_q),
    .verdict_pending(u_window.verdict_q),
    .verdict_channel(u_window.channel_q),
    .verdict_number(u_window.number_q),
    .verdict_seed(u_window.seed_q),
    .verdict_ahead(u_window.ahead_q),
    .verdict_inside(u_window.inside_new_q)
);
