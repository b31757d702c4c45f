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

    // Type byte of a message at its first slot (E0)
    input logic                     lookup_i,
    input logic [TypeCodeWidth-1:0] type_byte_i,

    // Type entry of each copy (E1)
    output entry_t [1:0] entry_o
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

  // Shadow write decode
  logic                      write_type;
  logic [TypeIndexWidth-1:0] write_index;
  logic [ TypeWordWidth-1:0] write_word;

  assign write_index = shadow_i.address[TypeWordWidth+:TypeIndexWidth];
  assign write_word = shadow_i.address[TypeWordWidth-1:0];
  assign write_type = shadow_i.valid && shadow_i.address < ImageAddrWidth'(TypeRegion) &&
      32'(write_index) < CFG.types;

  // Type configuration, two copies of per-entry registers
  type_cfg_t [Copies-1:0][CFG.types-1:0]                      type_cfg;
  desc_t     [Copies-1:0][CFG.types-1:0][CFG.descriptors-1:0] descriptor;

  for (genvar c = 0; c < Copies; c++) begin : g_copy
    for (genvar t = 0; t < CFG.types; t++) begin : g_type
      logic      type_write;
      type_cfg_t type_cfg_q;

      assign type_write = write_type && shadow_i.copy == 1'(c) && write_index == TypeIndexWidth'(t);

      always_ff @(posedge clk) begin
        if (type_write && write_word == '0) begin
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
          if (type_write && write_word == TypeWordWidth'(ImageTypeDescBase + d)) begin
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
  logic                            read_type;
  logic      [ TypeIndexWidth-1:0] read_index;
  type_cfg_t                       read_cfg;
  desc_t     [CFG.descriptors-1:0] read_descriptors;
  rbd_t                            read_words;

  assign read_index = readback_i.address[TypeWordWidth+:TypeIndexWidth];
  assign read_type = readback_i.valid && readback_i.address < ImageAddrWidth'(TypeRegion) &&
      32'(read_index) < CFG.types;
  assign read_cfg = type_cfg[readback_i.copy][read_index];
  assign read_descriptors = descriptor[readback_i.copy][read_index];

  always_comb begin
    logic  [TypeWordWidth-1:0] word;
    desc_t                     entry;
    word       = '0;
    entry      = '0;
    read_words = '0;
    for (int k = 0; k < ReadbackWords; k++) begin
      word = {readback_i.address[TypeWordWidth-1:2], 2'(k)};
      if (read_type && word == '0) begin
        read_words[WordWidth*k+EnableBit] = read_cfg.enable;
        read_words[WordWidth*k+TriggerLow+:DescIndexWidth] = read_cfg.trigger;
        read_words[WordWidth*k+KeyLow+:DescIndexWidth] = read_cfg.key;
        read_words[WordWidth*k+:TypeCodeWidth] = read_cfg.code;
      end else if (read_type && word >= TypeWordWidth'(ImageTypeDescBase) &&
                   word < TypeWordWidth'(ImageTypeDescBase + CFG.descriptors)) begin
        entry = read_descriptors[DescIndexWidth'(word-TypeWordWidth'(ImageTypeDescBase))];
        read_words[WordWidth*k+EnableBit] = entry.enable;
        read_words[WordWidth*k+SignedBit] = entry.signed_value;
        read_words[WordWidth*k+BigEndianBit] = entry.big_endian;
        read_words[WordWidth*k+LengthLow+:LengthWidth] = entry.length_m1;
        read_words[WordWidth*k+:DescOffsetWidth] =
            DescOffsetWidth'(entry.finish - MessageOffsetWidth'(entry.length_m1));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) readback_o <= '0;
    else readback_o <= read_words;
  end

  // Type lookup in both copies; the context is chosen a cycle later
  for (genvar c = 0; c < Copies; c++) begin : g_lookup
    logic   [     CFG.types-1:0] match;
    logic   [     CFG.types-1:0] lowest;
    logic                        unknown;
    logic   [TypeIndexWidth-1:0] index;
    logic                        held_unknown_q;
    logic   [TypeIndexWidth-1:0] held_index_q;
    logic                        fetch_unknown;
    logic   [TypeIndexWidth-1:0] fetch_index;
    logic   [DescIndexWidth-1:0] fetch_key;
    logic   [DescIndexWidth-1:0] fetch_trigger;
    entry_t                      entry_q;

    // Match the type byte against every enabled code
    always_comb begin
      for (int t = 0; t < CFG.types; t++) begin
        match[t] = type_cfg[c][t].enable && type_cfg[c][t].code == type_byte_i;
      end
      lowest  = match & ~(match - 1'b1);
      unknown = match == '0;
      index   = '0;
      for (int t = 0; t < CFG.types; t++) begin
        if (lowest[t]) index = index | TypeIndexWidth'(t);
      end
    end

    // Hold the message type for its later slots
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_unknown_q <= 1'b1;
        held_index_q   <= '0;
      end else if (lookup_i) begin
        held_unknown_q <= unknown;
        held_index_q   <= index;
      end
    end

    assign fetch_unknown = lookup_i ? unknown : held_unknown_q;
    assign fetch_index = lookup_i ? index : held_index_q;
    assign fetch_key = type_cfg[c][fetch_index].key;
    assign fetch_trigger = type_cfg[c][fetch_index].trigger;

    always_ff @(posedge clk) begin
      entry_q.unknown     <= fetch_unknown;
      entry_q.index       <= fetch_index;
      entry_q.key         <= fetch_key;
      entry_q.trigger     <= fetch_trigger;
      entry_q.descriptors <= descriptor[c][fetch_index];
    end

    assign entry_o[c] = entry_q;
  end

endmodule
