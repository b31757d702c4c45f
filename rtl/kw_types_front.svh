// Front-end internal structs

// Payload beat, kw_ingress to kw_msgsplit
typedef struct packed {
  logic                           valid;
  logic [kw_pkg::DataWidth-1:0]   data;
  logic [kw_pkg::BeatBytes-1:0]   payload;
  logic                           first;
  logic                           last;
  logic                           truncated;
  logic                           verdict_valid;
  logic                           verdict_pass;
  logic [kw_pkg::TagWidth-1:0]    tag;
} beat_t;

// Message map of one beat, kw_msgsplit to kw_extract
typedef struct packed {
  logic                             valid;
  logic [kw_pkg::DataWidth-1:0]     data;
  logic                             first;
  logic                             last;
  logic [5:0]                       start;
  logic [4:0]                       finish;
  logic [kw_pkg::SequenceWidth-1:0] message_sequence;
  logic                             context_id;
  logic                             swap;
  logic                             no_model;
  logic [kw_pkg::TagWidth-1:0]      tag;
} split_t;
