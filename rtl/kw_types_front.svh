// Front-end structs

// Frame beat in its capture cycle, kw_ingress to kw_msgsplit, from registers
typedef struct packed {
  logic                         valid;
  logic [kw_pkg::DataWidth-1:0] data;
  logic                         first;
  logic                         last;
  logic                         start;
  logic [3:0]                   start_position;
  logic                         verdict;
  logic [FilterIndexWidth-1:0]  channel;
  logic [kw_pkg::TagWidth-1:0]  tag;
} beat_t;

// Payload end in the same beat, decoded from the capture flops
typedef struct packed {
  logic       finish;
  logic [4:0] finish_position;
} beat_end_t;

// Window and message map, kw_msgsplit to kw_extract.
// The window, lookup and start describe a beat in its capture cycle (E0).
// The remaining fields describe the same beat one cycle later (E1).
// Every field leaves a register of kw_msgsplit, except the current beat, which is the capture
// flops of kw_ingress.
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
