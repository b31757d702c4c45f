// Type table and type lookup

module kw_extract_table
  import kw_pkg::*;
#(
    parameter kw_cfg_t CFG = KW_CFG,
    parameter type shw_t = logic,
    parameter type rbq_t = logic,
    parameter type rbd_t = logic,
    parameter type entry_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Shadow write and readback
    input  shw_t shadow_i,
    input  rbq_t readback_i,
    output rbd_t readback_o,

    // Type byte of a message at its first slot, and the slot's context (E0)
    input logic                     lookup_i,
    input logic [TypeCodeWidth-1:0] type_byte_i,
    input logic                     context_i,

    // Type entry of the slot's message (E1)
    output entry_t entry_o
);

  `include "kw_widths.svh"

  localparam int unsigned Copies = 2;
  localparam int unsigned MessageOffsetWidth = DescOffsetWidth + 1;
  localparam int unsigned LengthWidth = 3;
  localparam int unsigned TypeWordWidth = $clog2(ImageTypeStride);
  localparam int unsigned TypeRegion = ImageTypeStride * 16;
  localparam int unsigned ReadbackWords = 4;
  localparam int unsigned WordWidth = 32;

  // Image word fields
  localparam int unsigned EnableBit = 31;
  localparam int unsigned SignedBit = 30;
  localparam int unsigned BigEndianBit = 29;
  localparam int unsigned LengthLow = 24;
  localparam int unsigned TriggerLow = 12;
  localparam int unsigned KeyLow = 8;

  typedef struct packed {
    logic                      enable;
    logic [DescIndexWidth-1:0] trigger;
    logic [DescIndexWidth-1:0] key;
    logic [TypeCodeWidth-1:0]  code;
  } type_cfg_t;

  typedef struct packed {
    logic                          enable;
    logic                          signed_value;
    logic                          big_endian;
    logic [LengthWidth-1:0]        length_m1;
    logic [MessageOffsetWidth-1:0] finish;
  } desc_t;

  // Decode the written entry once, by copy and type and by word
  localparam int unsigned TypeSlots = Copies << TypeIndexWidth;

  logic                       write_type;
  logic [ TypeIndexWidth-1:0] write_index;
  logic [  TypeWordWidth-1:0] write_word;
  logic [      TypeSlots-1:0] write_slot;
  logic [ImageTypeStride-1:0] write_offset;

  assign write_index = shadow_i.address[TypeWordWidth+:TypeIndexWidth];
  assign write_word = shadow_i.address[TypeWordWidth-1:0];
  assign write_type = shadow_i.valid && shadow_i.address < ImageAddrWidth'(TypeRegion) &&
      32'(write_index) < CFG.types;

  kw_decode #(
      .WIDTH(TypeIndexWidth + 1),
      .COUNT(TypeSlots)
  ) u_slot_decode (
      .enable_i(write_type),
      .index_i ({shadow_i.copy, write_index}),
      .select_o(write_slot)
  );

  kw_decode #(
      .WIDTH(TypeWordWidth),
      .COUNT(ImageTypeStride)
  ) u_word_decode (
      .enable_i(1'b1),
      .index_i (write_word),
      .select_o(write_offset)
  );

  // Type configuration, two copies of per-entry registers
  type_cfg_t [Copies-1:0][CFG.types-1:0]                      type_cfg;
  desc_t     [Copies-1:0][CFG.types-1:0][CFG.descriptors-1:0] descriptor;

  for (genvar c = 0; c < Copies; c++) begin : g_copy
    for (genvar t = 0; t < CFG.types; t++) begin : g_type
      logic      type_write;
      type_cfg_t type_cfg_q;

      assign type_write = write_slot[(c<<TypeIndexWidth)+t];

      always_ff @(posedge clk) begin
        if (type_write && write_offset[0]) begin
          type_cfg_q <= '{
              enable: shadow_i.data[EnableBit],
              trigger: shadow_i.data[TriggerLow+:DescIndexWidth],
              key: shadow_i.data[KeyLow+:DescIndexWidth],
              code: shadow_i.data[TypeCodeWidth-1:0]
          };
        end
      end

      assign type_cfg[c][t] = type_cfg_q;

      for (genvar d = 0; d < CFG.descriptors; d++) begin : g_desc
        desc_t descriptor_q;

        // Store the end offset, which is what the lanes compare against.
        always_ff @(posedge clk) begin
          if (type_write && write_offset[ImageTypeDescBase+d]) begin
            descriptor_q <= '{
                enable: shadow_i.data[EnableBit],
                signed_value: shadow_i.data[SignedBit],
                big_endian: shadow_i.data[BigEndianBit],
                length_m1: shadow_i.data[LengthLow+:LengthWidth],
                finish:
                MessageOffsetWidth
                '(
                shadow_i.data[DescOffsetWidth-1:0]
                ) +
                MessageOffsetWidth
                '(
                shadow_i.data[LengthLow+:LengthWidth]
                )
            };
          end
        end

        assign descriptor[c][t][d] = descriptor_q;
      end
    end
  end

  // Readback of four aligned words
  logic                                                 read_type;
  logic      [ TypeIndexWidth-1:0]                      read_index;
  type_cfg_t [         Copies-1:0]                      copy_cfg;
  type_cfg_t                                            read_cfg;
  desc_t     [         Copies-1:0][CFG.descriptors-1:0] copy_descriptors;
  desc_t     [CFG.descriptors-1:0]                      read_descriptors;
  rbd_t                                                 read_words;

  assign read_index = readback_i.address[TypeWordWidth+:TypeIndexWidth];
  assign read_type = readback_i.valid && readback_i.address < ImageAddrWidth'(TypeRegion) &&
      32'(read_index) < CFG.types;

  for (genvar c = 0; c < Copies; c++) begin : g_read_copy
    kw_mux #(
        .COUNT(CFG.types),
        .WIDTH($bits(type_cfg_t))
    ) u_type (
        .data_i  (type_cfg[c]),
        .select_i(read_index),
        .data_o  (copy_cfg[c])
    );

    kw_mux #(
        .COUNT(CFG.types),
        .WIDTH($bits(desc_t) * CFG.descriptors)
    ) u_descriptors (
        .data_i  (descriptor[c]),
        .select_i(read_index),
        .data_o  (copy_descriptors[c])
    );
  end

  assign read_cfg = copy_cfg[readback_i.copy];
  assign read_descriptors = copy_descriptors[readback_i.copy];

  for (genvar k = 0; k < ReadbackWords; k++) begin : g_read_word
    logic  [ TypeWordWidth-1:0] word;
    logic  [DescIndexWidth-1:0] desc_word;
    logic                       is_type;
    logic                       is_desc;
    desc_t                      entry;
    logic  [     WordWidth-1:0] value;

    assign word = {readback_i.address[TypeWordWidth-1:2], 2'(k)};
    assign desc_word = DescIndexWidth'(word - TypeWordWidth'(ImageTypeDescBase));
    assign is_type = read_type && word == '0;
    assign is_desc = read_type && word >= TypeWordWidth'(ImageTypeDescBase) &&
        word < TypeWordWidth'(ImageTypeDescBase + CFG.descriptors);

    kw_mux #(
        .COUNT(CFG.descriptors),
        .WIDTH($bits(desc_t))
    ) u_descriptor (
        .data_i  (read_descriptors),
        .select_i(desc_word),
        .data_o  (entry)
    );

    always_comb begin
      value = '0;
      if (is_type) begin
        value[EnableBit] = read_cfg.enable;
        value[TriggerLow+:DescIndexWidth] = read_cfg.trigger;
        value[KeyLow+:DescIndexWidth] = read_cfg.key;
        value[TypeCodeWidth-1:0] = read_cfg.code;
      end else if (is_desc) begin
        value[EnableBit] = entry.enable;
        value[SignedBit] = entry.signed_value;
        value[BigEndianBit] = entry.big_endian;
        value[LengthLow+:LengthWidth] = entry.length_m1;
        value[DescOffsetWidth-1:0] =
            DescOffsetWidth'(entry.finish - MessageOffsetWidth'(entry.length_m1));
      end
    end

    assign read_words[WordWidth*k+:WordWidth] = value;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) readback_o <= '0;
    else readback_o <= read_words;
  end

  // Match the type byte against every enabled code of both copies
  logic [Copies-1:0][CFG.types-1:0] copy_match;

  for (genvar c = 0; c < Copies; c++) begin : g_match
    for (genvar t = 0; t < CFG.types; t++) begin : g_type
      assign copy_match[c][t] = type_cfg[c][t].enable && type_cfg[c][t].code == type_byte_i;
    end
  end

  // Take the lowest match in the slot's context
  logic [     CFG.types-1:0] match;
  logic [     CFG.types-1:0] lowest;
  logic                      unknown;
  logic [TypeIndexWidth-1:0] index;

  assign match   = copy_match[context_i];
  assign lowest  = match & ~(match - 1'b1);
  assign unknown = match == '0;

  always_comb begin
    index = '0;
    for (int t = 0; t < CFG.types; t++) begin
      if (lowest[t]) index = index | TypeIndexWidth'(t);
    end
  end

  // Hold the message type for its later slots
  logic                      held_unknown_q;
  logic [TypeIndexWidth-1:0] held_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_unknown_q <= 1'b1;
      held_index_q   <= '0;
    end else if (lookup_i) begin
      held_unknown_q <= unknown;
      held_index_q   <= index;
    end
  end

  // Select the context's copy of every type first, because the context is known early in the
  // cycle and the type index late
  typedef struct packed {
    logic [DescIndexWidth-1:0]   key;
    logic [DescIndexWidth-1:0]   trigger;
    desc_t [CFG.descriptors-1:0] descriptors;
  } fetch_t;

  fetch_t [     CFG.types-1:0] context_types;
  fetch_t                      fetched;
  logic                        fetch_unknown;
  logic   [TypeIndexWidth-1:0] fetch_index;

  for (genvar t = 0; t < CFG.types; t++) begin : g_context_type
    assign context_types[t] = '{
            key: type_cfg[context_i][t].key,
            trigger: type_cfg[context_i][t].trigger,
            descriptors: descriptor[context_i][t]
        };
  end

  assign fetch_unknown = lookup_i ? unknown : held_unknown_q;
  assign fetch_index   = lookup_i ? index : held_index_q;

  kw_mux #(
      .COUNT(CFG.types),
      .WIDTH($bits(fetch_t))
  ) u_fetch (
      .data_i  (context_types),
      .select_i(fetch_index),
      .data_o  (fetched)
  );

  // Register the entry at E1
  entry_t entry_q;

  always_ff @(posedge clk) begin
    entry_q.context_id  <= context_i;
    entry_q.unknown     <= fetch_unknown;
    entry_q.index       <= fetch_index;
    entry_q.key         <= fetched.key;
    entry_q.trigger     <= fetched.trigger;
    entry_q.descriptors <= fetched.descriptors;
  end

  assign entry_o = entry_q;

endmodule
