// Single-line assumption of the proofs

// The proofs cover one line. The merged stream is cut from kw_arbiter and taken equal to line A's
// kw_ingress outputs, which is what the arbiter passes through with only line A enabled, so the
// arbiter, line B and their state drop out of the proof.
module kw_fv_line_a
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG
) (
    clk,
    frame_config_a,
    payload_beat_a,
    payload_end_a,
    frame_status_a,
    frame_config,
    payload_beat,
    payload_end,
    frame_status
);

  `include "kw_types.svh"

  input logic clk;

  // Line A
  input gcfg_t frame_config_a;
  input beat_t payload_beat_a;
  input beat_end_t payload_end_a;
  input frame_t frame_status_a;

  // Merged stream, cut
  input gcfg_t frame_config;
  input beat_t payload_beat;
  input beat_end_t payload_end;
  input frame_t frame_status;

  kw_fv_assume assume_line_a (
      .clk   (clk),
      .enable(1'b1),
      .holds (frame_config == frame_config_a && payload_beat == payload_beat_a &&
               payload_end == payload_end_a && frame_status == frame_status_a)
  );

endmodule

bind kw_top kw_fv_line_a #(
    .CFG(CFG)
) u_fv_line_a (
    .clk           (clk),
    .frame_config_a(frame_config_a),
    .payload_beat_a(payload_beat_a),
    .payload_end_a (payload_end_a),
    .frame_status_a(frame_status_a),
    .frame_config  (frame_config),
    .payload_beat  (payload_beat),
    .payload_end   (payload_end),
    .frame_status  (frame_status)
);
