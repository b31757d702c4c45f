// Context controller proof harness

module kw_fv_context
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG
) (
    clk,
    rst_n,
    reset_n,
    context_state,
    context_request,
    context_response,
    shadow_write,
    readback_request,
    readback_late,
    accept,
    retire,
    controller_state,
    inflight_even,
    inflight_odd,
    shadow_read_stage,
    fetch_active,
    fetch_group,
    scan_start,
    request_scan,
    scan_flight,
    beat_valid,
    scan_done,
    cam_commit,
    cam_commit_copies
);

  `include "kw_types.svh"

  localparam int unsigned CountWidth = 8;
  localparam logic [CountWidth-1:0] CountMax = '1;
  localparam int unsigned LateStages = ReadbackLatency - 1;
  localparam int unsigned ResponseCycles = ReadbackLatency + 2;
  localparam int unsigned ShadowWriteEdges = 2;
  localparam int unsigned AgeWidth = 4;
  localparam int unsigned LastGroup = ImageWords / 4 - 1;

  input logic clk;
  input logic rst_n;
  input logic reset_n;

  // Register access from kw_csr, free in this proof, and its response
  input regq_t context_request;
  input regd_t context_response;

  // Outputs of kw_ctx
  input ctxs_t context_state;
  input shw_t shadow_write;
  input rbq_t readback_request;
  input rbq_t readback_late;

  // Acceptance and retirement reports, free in this proof
  input acc_t accept;
  input ret_t retire;

  // State and in-flight counts inside kw_ctx
  input kw_ctx_state_e controller_state;
  input logic [CountWidth-1:0] inflight_even;
  input logic [CountWidth-1:0] inflight_odd;

  // Shadow read in flight inside kw_ctx, one bit per cycle since its request
  input logic [ReadbackLatency:0] shadow_read_stage;

  // Scan fetch inside kw_ctx and the next group of four words it requests
  input logic fetch_active;
  input logic [ImageAddrWidth-3:0] fetch_group;

  // Scan start, scan requests and answers in flight, scan beat and end
  input logic scan_start;
  input logic request_scan;
  input logic [ReadbackLatency-1:0] scan_flight;
  input logic beat_valid;
  input logic scan_done;

  // CAM commit of kw_csr and its copies for the CAM entry groups
  input commit_t cam_commit;
  input commit_copies_t cam_commit_copies;

  kw_fv_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Count each context's messages from the reports
  logic [1:0][CountWidth-1:0] count_q;
  logic                       active_q;

  for (genvar c = 0; c < 2; c++) begin : g_count
    logic add;
    logic remove;

    assign add = accept.accept && accept.context_id == 1'(c);
    assign remove = retire.retire && retire.context_id == 1'(c);

    always_ff @(posedge clk or negedge reset_n) begin
      if (!reset_n) begin
        count_q[c] <= '0;
      end else begin
        count_q[c] <= count_q[c] + CountWidth'(add) - CountWidth'(remove);
      end
    end
  end

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= context_state.active;
    end
  end

  // Reports as kw_msgsplit and kw_align make them
  logic accept_active;
  logic accept_room;
  logic retire_accepted;

  assign accept_active = !accept.accept || accept.context_id == active_q;
  assign accept_room = !accept.accept || count_q[accept.context_id] != CountMax;
  assign retire_accepted = !retire.retire || count_q[retire.context_id] != '0;

  kw_fv_assume assume_accept_active (
      .clk   (clk),
      .enable(reset_n),
      .holds (accept_active)
  );

  kw_fv_assume assume_accept_room (
      .clk   (clk),
      .enable(reset_n),
      .holds (accept_room)
  );

  kw_fv_assume assume_retire_accepted (
      .clk   (clk),
      .enable(reset_n),
      .holds (retire_accepted)
  );

  // Shadow writes reach only the inactive copy, and only once it has drained
  logic counts_match;
  logic drained_outside_drain;
  logic write_inactive;
  logic write_drained;

  assign counts_match = inflight_even == count_q[0] && inflight_odd == count_q[1];
  assign drained_outside_drain = controller_state == CTX_DRAINING ||
      ((controller_state == CTX_IDLE || controller_state == CTX_SCANNING) &&
       count_q[!context_state.active] == '0);
  assign write_inactive = !shadow_write.valid || shadow_write.copy != context_state.active;
  assign write_drained = !shadow_write.valid || count_q[shadow_write.copy] == '0;

  kw_fv_assert inflight_counts (
      .clk   (clk),
      .enable(reset_n),
      .holds (counts_match)
  );

  kw_fv_assert old_context_drained (
      .clk   (clk),
      .enable(reset_n),
      .holds (drained_outside_drain)
  );

  kw_fv_assert shadow_write_inactive (
      .clk   (clk),
      .enable(reset_n),
      .holds (write_inactive)
  );

  kw_fv_assert shadow_write_drained (
      .clk   (clk),
      .enable(reset_n),
      .holds (write_drained)
  );

  // Track the open register request and whether every request waited for its response
  logic                request_open_q;
  logic                protocol_kept_q;
  logic [AgeWidth-1:0] request_age_q;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      request_open_q  <= 1'b0;
      protocol_kept_q <= 1'b1;
      request_age_q   <= '0;
    end else begin
      if (context_request.valid) begin
        request_open_q <= 1'b1;
        request_age_q  <= AgeWidth'(1);
      end else if (context_response.valid) begin
        request_open_q <= 1'b0;
      end else if (request_open_q && request_age_q != '1) begin
        request_age_q <= request_age_q + 1'b1;
      end
      if (context_request.valid && request_open_q) protocol_kept_q <= 1'b0;
    end
  end

  // Every request is answered within the time of a shadow read, and a shadow read waits in the
  // stage of its age
  logic                     answered_in_time;
  logic                     answer_when_open;
  logic [ReadbackLatency:0] read_stage;
  logic                     read_in_stage;

  assign answered_in_time = !request_open_q || request_age_q <= AgeWidth'(ResponseCycles);
  assign answer_when_open = !context_response.valid || request_open_q;
  assign read_stage = request_open_q && !context_response.valid ?
      (ReadbackLatency + 1)'(1) << (request_age_q - 1'b1) : '0;
  assign read_in_stage = shadow_read_stage == read_stage;

  kw_fv_assert response_after_request (
      .clk   (clk),
      .enable(reset_n && protocol_kept_q),
      .holds (answer_when_open)
  );

  kw_fv_assert shadow_read_in_stage (
      .clk   (clk),
      .enable(reset_n && protocol_kept_q),
      .holds (read_in_stage)
  );

  kw_fv_assert response_in_time (
      .clk   (clk),
      .enable(reset_n && protocol_kept_q),
      .holds (answered_in_time)
  );

  // The late readback request is the request of two cycles before
  rbq_t [LateStages:1] request_history;
  logic                late_request_delayed;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      request_history <= '0;
    end else begin
      request_history <= {request_history[LateStages-1:1], readback_request};
    end
  end

  assign late_request_delayed = readback_late == request_history[LateStages];

  kw_fv_assert readback_late_delay (
      .clk   (clk),
      .enable(reset_n),
      .holds (late_request_delayed)
  );

  // The scan fetches only while scanning and stops after the last group, and nothing of a scan is
  // left in flight outside SCANNING
  logic fetch_in_scan;
  logic scan_empty;

  assign scan_empty = controller_state == CTX_SCANNING || (!scan_start && !fetch_active &&
      !request_scan && scan_flight == '0 && !beat_valid && !scan_done);

  kw_fv_assert scan_only_while_scanning (
      .clk   (clk),
      .enable(reset_n),
      .holds (scan_empty)
  );

  assign fetch_in_scan = !fetch_active ||
      (controller_state == CTX_SCANNING && fetch_group <= (ImageAddrWidth - 2)'(LastGroup));

  kw_fv_assert fetch_while_scanning (
      .clk   (clk),
      .enable(reset_n),
      .holds (fetch_in_scan)
  );

  // No readback request until every unit has stored the latest shadow write
  logic [AgeWidth-1:0] write_age_q;
  logic [AgeWidth-1:0] write_age;
  logic                readback_after_write;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      write_age_q <= '1;
    end else begin
      write_age_q <= write_age == '1 ? write_age : write_age + 1'b1;
    end
  end

  assign write_age = shadow_write.valid ? '0 : write_age_q;
  assign readback_after_write = !readback_request.valid || write_age >= AgeWidth'(ShadowWriteEdges);

  kw_fv_assert readback_after_shadow_write (
      .clk   (clk),
      .enable(reset_n && protocol_kept_q),
      .holds (readback_after_write)
  );

  // Every commit copy equals the commit, which the proofs that free them assume
  for (genvar g = 0; g < InstrumentCopies; g++) begin : g_commit_copy
    kw_fv_assert commit_copies_agree (
        .clk   (clk),
        .enable(reset_n),
        .holds (cam_commit_copies[g] == cam_commit)
    );
  end

  // Reach a shadow write
  kw_fv_cover reach_shadow_write (
      .clk   (clk),
      .enable(reset_n),
      .holds (shadow_write.valid)
  );

  // Reach a readback request right after a shadow write's response, and a shadow read's answer
  kw_fv_cover reach_readback_after_write (
      .clk   (clk),
      .enable(reset_n && protocol_kept_q),
      .holds (readback_request.valid && write_age == AgeWidth'(ShadowWriteEdges))
  );

  kw_fv_cover reach_shadow_read_answer (
      .clk(clk),
      .enable(reset_n && protocol_kept_q),
      .holds (context_response.valid && !context_response.error &&
              request_age_q == AgeWidth'(ResponseCycles))
  );

endmodule

bind kw_top kw_fv_context #(
    .CFG(CFG)
) u_fv_context (
    .clk              (clk),
    .rst_n            (rst_n),
    .reset_n          (reset_n),
    .context_state    (context_state),
    .context_request  (context_request),
    .context_response (context_response),
    .shadow_write     (shadow_write),
    .readback_request (readback_request),
    .readback_late    (readback_late),
    .accept           (accept),
    .retire           (retire),
    .controller_state (u_ctx.state),
    .inflight_even    (u_ctx.inflight[0]),
    .inflight_odd     (u_ctx.inflight[1]),
    .shadow_read_stage(u_ctx.shadow_read_stage),
    .fetch_active     (u_ctx.fetch_active),
    .fetch_group      (u_ctx.fetch_group),
    .scan_start       (u_ctx.scan_start),
    .request_scan     (u_ctx.request_scan),
    .scan_flight      (u_ctx.scan_flight),
    .beat_valid       (u_ctx.beat_valid),
    .scan_done        (u_ctx.scan_done),
    .cam_commit       (cam_commit),
    .cam_commit_copies(cam_commit_copies)
);
