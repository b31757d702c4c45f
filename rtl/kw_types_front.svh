// Front-end structs

// Frame beat in its capture cycle, kw_ingress to kw_msgsplit
typedef struct packed {
  logic                         valid;
  logic [kw_pkg::DataWidth-1:0] data;
  logic                         last;
  logic                         start;
  logic [3:0]                   start_position;
  logic                         finish;
  logic [4:0]                   finish_position;
  logic                         verdict;
  logic [kw_pkg::TagWidth-1:0]  tag;
} beat_t;

// Window and message map, kw_msgsplit to kw_extract.
// The window, lookup and start describe a beat in its capture cycle (E0).
// The remaining fields describe the same beat one cycle later (E1).
typedef struct packed {
  logic [kw_pkg::DataWidth-1:0]     previous;
  logic [kw_pkg::DataWidth-1:0]     current;
  logic                             lookup;
  logic [4:0]                       start;
  logic                             valid;
  logic                             first;
  logic                             last;
  logic [kw_pkg::DescOffsetWidth:0] offset;
  logic [3:0]                       finish;
  logic [kw_pkg::SequenceWidth-1:0] message_sequence;
  logic                             context_id;
  logic                             parity;
  logic                             swap;
  logic                             no_model;
  logic [kw_pkg::TagWidth-1:0]      tag;
} split_t;
