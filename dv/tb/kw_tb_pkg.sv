// Kawau-GBDT testbench classes

package kw_tb_pkg;
  import kw_pkg::*;
  import kw_cover_pkg::*;

`ifndef KW_BUILD
`define KW_BUILD KW_CFG
`endif

  localparam kw_cfg_t Cfg = `KW_BUILD;
  localparam int unsigned Latency = Cfg.latency;
  localparam int unsigned Instruments = 256;
  localparam int unsigned StateWords = 8;
  localparam int unsigned Types = 16;
  localparam int unsigned Descs = 16;
  localparam int unsigned Features = 32;
  localparam int unsigned Trees = 32;
  localparam int unsigned TreeNodes = 63;
  localparam int unsigned Leaves = 64;
  localparam int unsigned PoolSize = 1024;
  localparam int unsigned Filters = 16;
  localparam int unsigned Counters = 49;
  localparam int unsigned LineCounters = 6;
  localparam int unsigned MaxMessages = 8;
  localparam int unsigned MinMessage = 16;
  // Sequence beat of a frame that has none
  localparam int unsigned NoSequenceBeat = 32'hFFFF_FFFF;

  // Register kinds, numbered as in kw_dpi.c
  typedef enum int unsigned {
    REG_ID,
    REG_BUILD0,
    REG_BUILD1,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_FRAME_HDR,
    REG_FRAME_LEN,
    REG_TYPE_OFFSET,
    REG_FILTER_CFG,
    REG_FILTER_GROUP,
    REG_CTX_STATUS,
    REG_CTX_CRC_EXPECT,
    REG_CTX_ARM,
    REG_CTX_SWAP_SEQ,
    REG_CTX_CRC_SEEN,
    REG_COUNTER_LO,
    REG_COUNTER_HI,
    REG_CAM_KEY_LO,
    REG_CAM_KEY_HI,
    REG_CAM_CTRL,
    REG_ACT_BUY,
    REG_ACT_SELL,
    REG_SHADOW,
    REG_ID_VALUE,
    REG_COUNTER_COUNT,
    REG_IMG_WORDS,
    REG_LINE_CTRL,
    REG_SEQUENCE_FIELD,
    REG_IDLE_LIMIT,
    REG_RESYNC,
    REG_LINE_STATUS,
    REG_LONGEST_WAIT,
    REG_NEWEST
  } kw_reg_e;

  // Where a lookup stands against a CAM commit that discards a held update of its frame
  typedef enum int unsigned {
    READ_PLAIN,
    READ_BEFORE_COMMIT,
    READ_AFTER_COMMIT
  } kw_read_side_e;

  import "DPI-C" function int unsigned kw_reg_addr(
    input int unsigned reg_kind,
    input int unsigned index
  );

  function automatic bit [17:0] reg_addr(kw_reg_e kind, int unsigned index = 0);
    return 18'(kw_reg_addr(int'(kind), index));
  endfunction

  string counter_names[Counters] = '{
      "RX_FRAMES",
      "RX_DISCARDED",
      "RX_FILTERED",
      "RX_TRUNCATED",
      "RX_FCS_ERRORS",
      "MSG_ACCEPTED",
      "MSG_REJECTED",
      "DEC_PASS",
      "DEC_BUY",
      "DEC_SELL",
      "FLAGGED_PASS",
      "DROP_NO_MODEL",
      "DROP_UNKNOWN_TYPE",
      "DROP_NO_KEY",
      "DROP_CAM_MISS",
      "DROP_FCS",
      "RETRACTS",
      "SWAPS",
      "FIELD_OVERFLOW",
      "FEATURE_OVERFLOW",
      "LOG_DROPS",
      "LINE_ACCEPTED_A",
      "LINE_DUPLICATE_A",
      "LINE_STALE_A",
      "LINE_OVERFLOW_A",
      "LINE_CUT_A",
      "LINE_DELAYED_A",
      "LINE_ACCEPTED_B",
      "LINE_DUPLICATE_B",
      "LINE_STALE_B",
      "LINE_OVERFLOW_B",
      "LINE_CUT_B",
      "LINE_DELAYED_B",
      "LOST0",
      "LOST1",
      "LOST2",
      "LOST3",
      "LOST4",
      "LOST5",
      "LOST6",
      "LOST7",
      "LOST8",
      "LOST9",
      "LOST10",
      "LOST11",
      "LOST12",
      "LOST13",
      "LOST14",
      "LOST15"
  };

  // zlib crc32, table driven
  class kw_crc32;
    static bit [31:0] table_words[256];
    static bit ready = 0;

    static function void init();
      bit [31:0] c;
      for (int n = 0; n < 256; n++) begin
        c = 32'(n);
        for (int k = 0; k < 8; k++) c = c[0] ? (32'hEDB8_8320 ^ (c >> 1)) : (c >> 1);
        table_words[n] = c;
      end
      ready = 1;
    endfunction

    // Running value starts at 32'hFFFF_FFFF and is inverted at the end
    static function bit [31:0] add_byte(bit [31:0] running, byte unsigned b);
      if (!ready) init();
      return table_words[(running ^ 32'(b)) & 32'hFF] ^ (running >> 8);
    endfunction

    static function bit [31:0] of_bytes(byte unsigned data[$]);
      bit [31:0] running = 32'hFFFF_FFFF;
      foreach (data[i]) running = add_byte(running, data[i]);
      return ~running;
    endfunction
  endclass

  // Decoded model of one context, for fast evaluation
  class kw_ctx_cfg;
    bit type_en[Types];
    bit [7:0] type_code[Types];
    int unsigned type_key[Types];
    int unsigned type_trig[Types];
    bit desc_en[Types][Descs];
    bit desc_signed[Types][Descs];
    bit desc_be[Types][Descs];
    int unsigned desc_len[Types][Descs];
    int unsigned desc_off[Types][Descs];
    int unsigned upd_op[Types][StateWords];
    int unsigned upd_desc[Types][StateWords];
    bit feat_en[Features];
    bit feat_state[Features];
    int unsigned feat_word[Features];
    int unsigned feat_desc[Features];
    int unsigned feat_shift[Features];
    int feat_offset[Features];
    int bias;
    int thresholds[Features][$];
    int unsigned node_feat[Trees][TreeNodes];
    int unsigned node_rank[Trees][TreeNodes];
    bit node_right[Trees][TreeNodes];
    int leaf[Trees][Leaves];
  endclass

  // One copy of the context image
  class kw_image;
    bit [31:0] word[ImageWords];
    bit frozen;
    kw_ctx_cfg decoded;
    string name;

    static function bit [31:0] mask(int unsigned w);
      if (w < 'h200) begin
        int unsigned slot = w % ImageTypeStride;
        if (slot == 0) return 32'h8000_FFFF;
        if (slot <= 16) return 32'hE700_00FF;
        if (slot <= 24) return 32'h0007_000F;
        return 0;
      end
      if (w < 'h240) return (w % 2 == 0) ? 32'hC70F_000F : 32'hFFFF_FFFF;
      if (w == 'h240) return 32'h003F_FFFF;
      if (w < 'h400) return 0;
      if (w < 'h800) return ((w - 'h400) < Cfg.comparators) ? 32'h9F1F_FFFF : 0;
      if (w < 'h1000) begin
        if ((w - 'h800) / ImageNodeStride >= Cfg.trees) return 0;
        return ((w % ImageNodeStride) == 63) ? 0 : 32'h0001_1F1F;
      end
      if (w < 'h1800) return ((w - 'h1000) / ImageLeafStride < Cfg.trees) ? 32'h0000_FFFF : 0;
      return 0;
    endfunction

    function new(string name = "image");
      this.name = name;
    endfunction

    function void set(int unsigned w, bit [31:0] value);
      if (frozen) $fatal(1, "kw_image %s: write after freeze", name);
      word[w] = value & mask(w);
      decoded = null;
    endfunction

    function kw_image clone(string name);
      kw_image c = new(name);
      c.word = word;
      return c;
    endfunction

    function bit [31:0] crc();
      bit [31:0] running = 32'hFFFF_FFFF;
      for (int w = 0; w < ImageWords; w++)
        for (int b = 0; b < 4; b++) running = kw_crc32::add_byte(running, word[w][8*b+:8]);
      return ~running;
    endfunction

    function kw_ctx_cfg decode();
      kw_ctx_cfg c;
      if (decoded != null) return decoded;
      c = new();
      for (int t = 0; t < Types; t++) begin
        bit [31:0] v = word[ImageTypeStride*t];
        c.type_en[t] = v[31];
        c.type_trig[t] = v[15:12];
        c.type_key[t] = v[11:8];
        c.type_code[t] = v[7:0];
        for (int d = 0; d < Descs; d++) begin
          bit [31:0] dv = word[ImageTypeStride*t+ImageTypeDescBase+d];
          c.desc_en[t][d] = dv[31];
          c.desc_signed[t][d] = dv[30];
          c.desc_be[t][d] = dv[29];
          c.desc_len[t][d] = int'(dv[26:24]) + 1;
          c.desc_off[t][d] = dv[7:0];
        end
        for (int w = 0; w < StateWords; w++) begin
          bit [31:0] uv = word[ImageTypeStride*t+ImageTypeUpdateBase+w];
          c.upd_op[t][w] = uv[18:16];
          c.upd_desc[t][w] = uv[3:0];
        end
      end
      for (int f = 0; f < Features; f++) begin
        bit [31:0] fv = word[ImageFeatureBase+2*f];
        c.feat_en[f] = fv[31];
        c.feat_state[f] = fv[30];
        c.feat_word[f] = fv[26:24];
        c.feat_desc[f] = fv[19:16];
        c.feat_shift[f] = fv[3:0];
        c.feat_offset[f] = int'(word[ImageFeatureBase+2*f+1]);
        c.thresholds[f].delete();
      end
      c.bias = int'({{10{word[ImageBiasAddr][21]}}, word[ImageBiasAddr][21:0]});
      for (int p = 0; p < PoolSize; p++) begin
        bit [31:0] pv = word[ImagePoolBase+p];
        if (pv[31]) c.thresholds[pv[28:24]].push_back(int'(signed'(pv[15:0])));
      end
      for (int t = 0; t < Trees; t++) begin
        for (int n = 0; n < TreeNodes; n++) begin
          bit [31:0] nv = word[ImageNodeBase+ImageNodeStride*t+n];
          c.node_right[t][n] = nv[16];
          c.node_rank[t][n] = nv[12:8];
          c.node_feat[t][n] = nv[4:0];
        end
        for (int l = 0; l < Leaves; l++)
          c.leaf[t][l] = int'(signed'(word[ImageLeafBase+ImageLeafStride*t+l][15:0]));
      end
      decoded = c;
      return c;
    endfunction
  endclass

  // Global configuration, sampled at frame start
  class kw_global;
    int unsigned hdr_len;
    int unsigned len_offset;
    bit len_wide;
    bit len_be;
    int len_adjust;
    int unsigned type_offset;
    bit filter_en[Filters];
    bit filter_port_en[Filters];
    bit filter_group_en[Filters];
    bit [15:0] filter_port[Filters];
    bit [31:0] filter_group[Filters];

    function new();
      len_wide = 1;
      len_be = 1;
      type_offset = 2;
    endfunction

    function kw_global clone();
      kw_global g = new();
      g.hdr_len = hdr_len;
      g.len_offset = len_offset;
      g.len_wide = len_wide;
      g.len_be = len_be;
      g.len_adjust = len_adjust;
      g.type_offset = type_offset;
      g.filter_en = filter_en;
      g.filter_port_en = filter_port_en;
      g.filter_group_en = filter_group_en;
      g.filter_port = filter_port;
      g.filter_group = filter_group;
      return g;
    endfunction

    function bit [31:0] frame_len_word();
      return {16'(len_adjust), 6'd0, len_be, len_wide, 4'd0, 4'(len_offset)};
    endfunction

    function bit [31:0] filter_cfg_word(int k);
      return {filter_en[k], 13'd0, filter_port_en[k], filter_group_en[k], filter_port[k]};
    endfunction
  endclass

  // One type layout of the feed
  class kw_layout;
    bit used;
    int unsigned code;
    int unsigned key;
    int unsigned trigger;
    bit desc_en[Descs];
    int unsigned desc_off[Descs];
    int unsigned desc_len[Descs];
    bit desc_be[Descs];
    bit desc_signed[Descs];
  endclass

  // Live table write issued during a frame
  class kw_action;
    string kind;
    int unsigned beat;
    int unsigned beat_first;
    int unsigned beat_last;
    int unsigned index;
    bit [63:0] key;
    bit valid;
    bit clear;
    int buy;
    int sell;

    // Commit placed on an edge of the lookup window of message edge_message of its frame
    int edge_message = -1;
    bit edge_after;
  endclass

  // Frame content shared by replays
  class kw_frame_data;
    byte unsigned bytes[];
    int unsigned gap;
    int unsigned least_gap;
    bit fcs;
    bit [63:0] timestamp;
    kw_action actions[$];
    kw_action edge_commit;
    int unsigned line;

    // Copy of a datagram on one of two lines: its port (0 A, 1 B) and its first edge after the
    // start of the traffic
    bit copy;
    int unsigned port;
    longint start;
  endclass

  // One transmission of a frame
  class kw_frame;
    kw_frame_data data;
    longint beat_edge[];
    int unsigned beats_sent;
    kw_global global_cfg;
    longint earliest;
    int unsigned number;

    // A copy in the merged stream has its merged edges in beat_edge and its capture edges here
    longint port_edge[];

    function new(kw_frame_data data);
      this.data = data;
      beat_edge = new[(data.bytes.size() + BeatBytes - 1) / BeatBytes];
    endfunction

    // Capture edge of a beat at its own port
    function longint capture_edge(int unsigned beat);
      return port_edge.size() > beat ? port_edge[beat] : beat_edge[beat];
    endfunction

    function int unsigned beats();
      return beat_edge.size();
    endfunction
  endclass

  // Feed definition read from feed.txt
  class kw_feed;
    kw_global global_cfg;
    kw_layout layouts[Types];
    bit [63:0] inst_key[int unsigned];
    int options[string];

    function new();
      global_cfg = new();
      foreach (layouts[t]) layouts[t] = new();
    endfunction

    function int option(string name, int fallback = 0);
      if (options.exists(name)) return options[name];
      return fallback;
    endfunction

    function string read(string path);
      int fd;
      string line;
      string word;
      fd = $fopen(path, "r");
      if (fd == 0) return {"cannot open ", path};
      while ($fgets(line, fd) > 0) begin
        int n;
        int a[6];
        bit [63:0] big;
        if (line.len() < 2 || line.getc(0) == "#") continue;
        n = $sscanf(line, "%s", word);
        if (word == "framing") begin
          n = $sscanf(line, "%s %d %d %d %d %d %d", word, a[0], a[1], a[2], a[3], a[4], a[5]);
          global_cfg.hdr_len = a[0];
          global_cfg.len_offset = a[1];
          global_cfg.len_wide = a[2][0];
          global_cfg.len_be = a[3][0];
          global_cfg.len_adjust = a[4];
          global_cfg.type_offset = a[5];
        end else if (word == "filter") begin
          n = $sscanf(line, "%s %d %d %d %d %d %h", word, a[0], a[1], a[2], a[3], a[4], big);
          global_cfg.filter_en[a[0]] = a[1][0];
          global_cfg.filter_port_en[a[0]] = a[2][0];
          global_cfg.filter_group_en[a[0]] = a[3][0];
          global_cfg.filter_port[a[0]] = 16'(a[4]);
          global_cfg.filter_group[a[0]] = big[31:0];
        end else if (word == "type") begin
          n = $sscanf(line, "%s %d %h %d %d", word, a[0], a[1], a[2], a[3]);
          layouts[a[0]].used = 1;
          layouts[a[0]].code = a[1];
          layouts[a[0]].key = a[2];
          layouts[a[0]].trigger = a[3];
        end else if (word == "desc") begin
          n = $sscanf(line, "%s %d %d %d %d %d %d", word, a[0], a[1], a[2], a[3], a[4], a[5]);
          layouts[a[0]].desc_en[a[1]] = 1;
          layouts[a[0]].desc_off[a[1]] = a[2];
          layouts[a[0]].desc_len[a[1]] = a[3];
          layouts[a[0]].desc_be[a[1]] = a[4][0];
          layouts[a[0]].desc_signed[a[1]] = a[5][0];
        end else if (word == "inst") begin
          n = $sscanf(line, "%s %d %h", word, a[0], big);
          inst_key[a[0]] = big;
        end else if (word == "option") begin
          string name;
          string value;
          n = $sscanf(line, "%s %s %s", word, name, value);
          if (value.len() > 2 && value.substr(0, 1) == "0x") options[name] = value.substr(2, value.len() - 1).atohex();
          else options[name] = value.atoi();
        end else begin
          $fclose(fd);
          return {"bad feed line: ", line};
        end
      end
      $fclose(fd);
      return "";
    endfunction
  endclass

  // Register write of a two-line run, at an edge after the start of the traffic
  class kw_reg_step;
    longint at;
    string name;
    int unsigned index;
    bit [31:0] value;
  endclass

  // One line of frames.txt
  class kw_item;
    kw_frame_data frame;
    kw_global framing;
    kw_reg_step step;
  endclass

  function automatic int hex_nibble(byte c);
    if (c >= "0" && c <= "9") return c - "0";
    if (c >= "a" && c <= "f") return c - "a" + 10;
    if (c >= "A" && c <= "F") return c - "A" + 10;
    return -1;
  endfunction

  // Read frames.txt into items
  function automatic string read_frames(string path, kw_global base, ref kw_item items[$]);
    int fd;
    string line;
    string word;
    kw_action pending[$];
    kw_action pending_edge;
    kw_global current = base;
    int unsigned line_no = 0;
    fd = $fopen(path, "r");
    if (fd == 0) return {"cannot open ", path};
    while ($fgets(line, fd) > 0) begin
      int n;
      int a[6];
      bit [63:0] big;
      line_no++;
      if (line.len() < 2 || line.getc(0) == "#") continue;
      n = $sscanf(line, "%s", word);
      if (word == "frame") begin
        kw_frame_data fr = new();
        kw_item it = new();
        string hex;
        int count;
        n = $sscanf(line, "%s %d %d %h %s", word, a[0], a[1], big, hex);
        fr.gap = a[0];
        fr.least_gap = a[0];
        fr.fcs = a[1][0];
        fr.timestamp = big;
        fr.line = line_no;
        count = hex.len() / 2;
        fr.bytes = new[count];
        for (int i = 0; i < count; i++)
          fr.bytes[i] = byte'(hex_nibble(hex.getc(2 * i)) * 16 + hex_nibble(hex.getc(2 * i + 1)));
        fr.actions = pending;
        fr.edge_commit = pending_edge;
        pending.delete();
        pending_edge = null;
        it.frame = fr;
        items.push_back(it);
      end else if (word == "copy") begin
        kw_frame_data fr = new();
        kw_item it = new();
        string hex;
        int count;
        longint start;
        n = $sscanf(line, "%s %d %d %d %h %s", word, a[0], start, a[1], big, hex);
        if (n != 6 || a[0] > 1) begin
          $fclose(fd);
          return $sformatf("bad copy line %0d", line_no);
        end
        fr.copy = 1;
        fr.port = a[0];
        fr.start = start;
        fr.fcs = a[1][0];
        fr.timestamp = big;
        fr.line = line_no;
        count = hex.len() / 2;
        fr.bytes = new[count];
        for (int i = 0; i < count; i++)
          fr.bytes[i] = byte'(hex_nibble(hex.getc(2 * i)) * 16 + hex_nibble(hex.getc(2 * i + 1)));
        it.frame = fr;
        items.push_back(it);
      end else if (word == "reg") begin
        kw_item it = new();
        kw_reg_step step = new();
        longint at;
        string name;
        n = $sscanf(line, "%s %d %s %d %h", word, at, name, a[0], a[1]);
        if (n != 5) begin
          $fclose(fd);
          return $sformatf("bad reg line %0d", line_no);
        end
        step.at = at;
        step.name = name;
        step.index = a[0];
        step.value = a[1];
        it.step = step;
        items.push_back(it);
      end else if (word == "framing") begin
        kw_item it = new();
        kw_global g = current.clone();
        n = $sscanf(line, "%s %d %d %d %d %d %d", word, a[0], a[1], a[2], a[3], a[4], a[5]);
        g.hdr_len = a[0];
        g.len_offset = a[1];
        g.len_wide = a[2][0];
        g.len_be = a[3][0];
        g.len_adjust = a[4];
        g.type_offset = a[5];
        current = g;
        it.framing = g;
        items.push_back(it);
      end else if (word == "cam") begin
        kw_action act = new();
        n = $sscanf(line, "%s %d %d %d %h %d %d", word, a[0], a[4], a[1], big, a[2], a[3]);
        if (n != 7) begin
          $fclose(fd);
          return $sformatf("bad cam line %0d", line_no);
        end
        act.kind = "cam";
        act.beat_first = a[0];
        act.beat_last = a[4];
        act.index = a[1];
        act.key = big;
        act.valid = a[2][0];
        act.clear = a[3][0];
        pending.push_back(act);
      end else if (word == "cam_edge") begin
        kw_action act = new();
        string side;
        n = $sscanf(line, "%s %d %s %d %h %d %d", word, a[0], side, a[1], big, a[2], a[3]);
        if (n != 7 || !(side inside {"before", "after"}) || pending_edge != null) begin
          $fclose(fd);
          return $sformatf("bad cam_edge line %0d", line_no);
        end
        act.kind = "cam";
        act.edge_message = a[0];
        act.edge_after = side == "after";
        act.index = a[1];
        act.key = big;
        act.valid = a[2][0];
        act.clear = a[3][0];
        pending_edge = act;
      end else if (word == "act") begin
        kw_action act = new();
        n = $sscanf(line, "%s %d %d %d %d %d", word, a[0], a[4], a[1], a[2], a[3]);
        if (n != 6) begin
          $fclose(fd);
          return $sformatf("bad act line %0d", line_no);
        end
        act.kind = "act";
        act.beat_first = a[0];
        act.beat_last = a[4];
        act.index = a[1];
        act.buy = a[2];
        act.sell = a[3];
        pending.push_back(act);
      end else begin
        $fclose(fd);
        return $sformatf("bad frames line %0d", line_no);
      end
    end
    $fclose(fd);
    return "";
  endfunction

`include "kw_tb_rand.svh"
`include "kw_merge.svh"

  // Expected or observed record
  class kw_expect;
    bit [127:0] rec;
    longint due;
    longint outcome_edge;
    longint accept_edge;
    longint first_edge;
    longint end_edge;
    longint frame_edge;
    int unsigned frame_number;

    // Counter of the outcome of an accepted message, before any FCS suppression
    int unsigned reason;

    // Decision inputs, for the limit checks of score_limits
    int raw_score;
    int buy;
    int sell;

    // Cycles between the capture of the outcome beat (or errored last beat) at its port and its
    // merged edge
    longint lag;
    // State read against a discarding commit, and whether the other side would change the record
    kw_read_side_e read_side;
    bit read_side_matters;
  endclass

  // State words of one instrument as the frame in progress leaves them, before its last beat
  class kw_held_update;
    bit [63:0] words[StateWords];
    bit discard;
    bit read;
    bit late;
  endclass

  // Transaction-level reference model
  class kw_model;
    // Inputs gathered during the run
    kw_live_write writes[$];
    kw_swap_point swaps[$];

    // Live state
    bit [63:0] cam_key[Instruments];
    bit cam_valid[Instruments];
    int act_buy[Instruments];
    int act_sell[Instruments];
    bit act_known[Instruments];
    bit [63:0] state[Instruments][StateWords];
    longint unsigned count[Counters];
    int unsigned seq;
    int unsigned write_ptr;
    int unsigned swap_ptr;
    int unsigned skipped_frame;

    // Results
    kw_expect expected[$];
    kw_expect accepted[$];
    string errors[$];
    int unsigned messages;
    int unsigned decisions;
    int unsigned trace;

    // Discarded state updates that would have changed a word
    int unsigned lost_updates;

    // With two lines the RX_* counters count the frames at their ports and the messages come from
    // the copies in the merged stream, so each run does one part only
    bit rx_only;
    bit skip_rx;

    // Updates of the frame in progress by instrument, applied only at a good last beat, and those
    // that a commit has already discarded
    kw_held_update held[int unsigned];
    kw_held_update dropped[int unsigned];
    longint frame_end;

    // Held updates at good and errored last beats, and errored ones that would have changed a word
    int unsigned held_committed;
    int unsigned held_discarded;
    int unsigned fcs_lost_updates;
    int unsigned late_discards;

    function new();
      reset();
    endfunction

    // Block reset: INST_ACT is kept
    function void reset();
      foreach (cam_valid[i]) cam_valid[i] = 0;
      foreach (state[i, w]) state[i][w] = 0;
      held.delete();
      dropped.delete();
      foreach (count[n]) count[n] = 0;
      seq = 0;
      write_ptr = 0;
      swap_ptr = 0;
      skipped_frame = 0;
      writes.delete();
      swaps.delete();
      expected.delete();
      accepted.delete();
      messages = 0;
      decisions = 0;
    endfunction

    function void error(string text);
      if (errors.size() < 20) errors.push_back(text);
    endfunction

    // Context for a sequence number, null when no model is valid
    function kw_swap_point context_for(int unsigned s);
      kw_swap_point found = null;
      foreach (swaps[i]) if (swaps[i].seq <= s) found = swaps[i];
      return found;
    endfunction

    function void apply_write(kw_live_write wr);
      if (wr.is_cam) begin
        cam_key[wr.index] = wr.key;
        cam_valid[wr.index] = wr.valid;
        if (wr.clear) for (int w = 0; w < StateWords; w++) state[wr.index][w] = 0;
        // Drop the frame's held words of the entry, which this commit has already discarded
        if (held.exists(wr.index)) begin
          if (!held[wr.index].discard)
            error($sformatf("model: CAM commit to %0d (w %0d, b %0d) meets a held update that it does not discard",
                            wr.index, wr.w_edge, wr.b_edge));
          dropped[wr.index] = held[wr.index];
          held.delete(wr.index);
        end
        cover_commit(wr.clear);
      end else begin
        act_buy[wr.index] = wr.buy;
        act_sell[wr.index] = wr.sell;
        act_known[wr.index] = 1;
      end
    endfunction

    function int lookup(bit [63:0] key);
      for (int i = 0; i < Instruments; i++) if (cam_valid[i] && cam_key[i] == key) return i;
      return -1;
    endfunction

    // Bring the live tables to the view of a lookup at edge k
    function int lookup_at(bit [63:0] key, longint k, output int buy, output int sell);
      int hit;
      int hit_all;
      int saved_buy;
      int saved_sell;
      while (write_ptr < writes.size() && writes[write_ptr].b_edge + 8 <= k) begin
        apply_write(writes[write_ptr]);
        write_ptr++;
      end
      hit = lookup(key);
      // Writes in the free window must not change what this message sees
      for (int j = write_ptr; j < writes.size() && writes[j].w_edge < k + 8; j++) begin
        kw_live_write wr = writes[j];
        if (wr.is_cam) begin
          bit old_valid = cam_valid[wr.index];
          bit [63:0] old_key = cam_key[wr.index];
          cam_valid[wr.index] = wr.valid;
          cam_key[wr.index] = wr.key;
          hit_all = lookup(key);
          cam_valid[wr.index] = old_valid;
          cam_key[wr.index] = old_key;
          if (hit_all != hit || (hit >= 0 && wr.index == hit))
            error($sformatf("stimulus: CAM commit to %0d (w %0d, b %0d) inside the free window of a lookup at %0d",
                            wr.index, wr.w_edge, wr.b_edge, k));
        end else if (hit >= 0 && wr.index == hit) begin
          error($sformatf("stimulus: INST_ACT write to %0d (w %0d, b %0d) inside the free window of a lookup at %0d",
                          wr.index, wr.w_edge, wr.b_edge, k));
        end
      end
      if (hit >= 0) begin
        if (!act_known[hit]) error($sformatf("stimulus: INST_ACT[%0d] used before it was written", hit));
        buy = act_buy[hit];
        sell = act_sell[hit];
      end
      return hit;
    endfunction

    // True when a commit to the instrument has w >= k + 8 and b + 8 <= limit
    function bit commit_between(int unsigned inst, longint k, longint limit);
      for (int j = write_ptr; j < writes.size() && writes[j].w_edge < limit + 8; j++)
        if (writes[j].is_cam && writes[j].index == inst && writes[j].w_edge >= k + 8 && writes[j].b_edge + 8 <= limit)
          return 1;
      return 0;
    endfunction

    // True when a commit to the instrument lands between lookup and the frame's last beat f
    function bit update_discarded(int unsigned inst, longint k, longint f);
      bit discard = 0;
      for (int j = write_ptr; j < writes.size() && writes[j].w_edge < f + 8; j++) begin
        kw_live_write wr = writes[j];
        if (!wr.is_cam || wr.index != inst) continue;
        if (wr.w_edge >= k + 8 && wr.b_edge + 8 <= f) discard = 1;
        else if (wr.w_edge >= k + 8)
          error($sformatf("stimulus: CAM commit to %0d (w %0d, b %0d) inside the free window of an update at %0d",
                          inst, wr.w_edge, wr.b_edge, f));
      end
      return discard;
    endfunction

    // Words of an instrument as a lookup sees them: the frame's own held update, else the state.
    // Next to a commit that discards a held update of the frame, other gets the words that a
    // lookup on the other side of that commit would see.
    function void read_state(int unsigned inst, output bit [63:0] words[StateWords], output kw_read_side_e side,
                             output bit [63:0] other[StateWords]);
      side = READ_PLAIN;
      other = state[inst];
      if (held.exists(inst)) begin
        words = held[inst].words;
        held[inst].read = 1;
        if (held[inst].discard) begin
          side = READ_BEFORE_COMMIT;
          for (int j = write_ptr; j < writes.size(); j++)
            if (writes[j].is_cam && writes[j].index == inst) begin
              if (writes[j].clear) foreach (other[w]) other[w] = 0;
              break;
            end
        end
      end else begin
        words = state[inst];
        if (dropped.exists(inst)) begin
          side = READ_AFTER_COMMIT;
          other = dropped[inst].words;
        end
      end
    endfunction

    // Apply the frame's held updates at a good last beat, drop them all at an errored one
    function void end_frame(bit good);
      foreach (held[i]) begin
        kw_held_update h = held[i];
        cover_held_update(good, h.discard, h.read, h.late);
        if (h.discard && h.late) late_discards++;
        if (h.discard) continue;
        if (good) begin
          state[i] = h.words;
          held_committed++;
        end else begin
          held_discarded++;
          foreach (h.words[w]) if (h.words[w] != state[i][w]) begin
            fcs_lost_updates++;
            break;
          end
        end
      end
      held.delete();
      dropped.delete();
    endfunction

    // Byte of a frame as an unsigned number
    static function int unsigned get16(byte unsigned b[], int unsigned at);
      return {b[at], b[at+1]};
    endfunction

    // Channel (lowest matching filter entry, -1 for none), sequence number and sequence beat of a
    // frame, with the sequence field {BIG_ENDIAN, WIDE, OFFSET}. A frame without a sequence beat
    // gets NoSequenceBeat, so it is known to have no channel at its last beat.
    static function int frame_channel(kw_frame fr, bit [9:0] field, output bit [31:0] number,
                                      output int unsigned sequence_beat);
      byte unsigned b[];
      int unsigned flen = fr.data.bytes.size();
      int unsigned h = 14;
      int unsigned u;
      int unsigned ihl;
      int unsigned payload;
      int unsigned width = field[8] ? 8 : 4;
      bit [31:0] sum = 0;
      bit [31:0] dst;
      int unsigned dport;
      kw_global g = fr.global_cfg;
      number = 0;
      sequence_beat = NoSequenceBeat;

      // Checks whose bytes lie before the beat of the first payload byte take the sequence beat away
      if (fr.beats() < 2 || flen < 14) return -1;
      b = fr.data.bytes;
      if (get16(b, 12) == 16'h8100) h = 18;
      if (flen < h + 20 || get16(b, h - 2) != 16'h0800) return -1;
      ihl = b[h] & 8'h0F;
      if ((b[h] >> 4) != 4 || ihl < 5) return -1;
      if ((get16(b, h + 6) & 16'h3FFF) != 0 || b[h+9] != 17) return -1;
      u = h + 4 * ihl;
      if (flen < u + 8) return -1;
      payload = u + 8;
      if (get16(b, u + 4) < 8 && payload % BeatBytes == 2) return -1;
      sequence_beat = (payload + field[7:0] + width - 1) / BeatBytes;
      if (sequence_beat < payload / BeatBytes + 1) sequence_beat = payload / BeatBytes + 1;

      // The header checksum and a UDP length in the beat of the first payload byte leave it
      for (int i = 0; i < 2 * ihl; i++) sum += get16(b, h + 2 * i);
      while (sum[31:16] != 0) sum = sum[15:0] + sum[31:16];
      if (sum[15:0] != 16'hFFFF || get16(b, u + 4) < 8) return -1;
      dst = {b[h+16], b[h+17], b[h+18], b[h+19]};
      dport = get16(b, u + 2);

      // Low 32 bits: the first four bytes little-endian, the last four big-endian
      for (int i = 0; i < 4; i++) begin
        int unsigned at = field[9] ? payload + field[7:0] + width - 1 - i : payload + field[7:0] + i;
        number[8*i+:8] = at < flen ? b[at] : 8'h00;
      end
      for (int k = 0; k < Filters; k++)
        if (g.filter_en[k] && (!g.filter_port_en[k] || g.filter_port[k] == dport) &&
            (!g.filter_group_en[k] || g.filter_group[k] == dst))
          return k;
      return -1;
    endfunction

    // Process every frame transmitted in order
    function void run(kw_frame frames[$]);
      foreach (frames[i]) process_frame(frames[i]);
    endfunction

    function void process_frame(kw_frame fr);
      byte unsigned b[];
      int unsigned flen;
      int unsigned h;
      int unsigned ihl;
      int unsigned u;
      int unsigned udp_len;
      int unsigned dport;
      bit [31:0] dst;
      bit [31:0] sum;
      bit pass;
      int unsigned p_len;
      int unsigned q_len;
      int unsigned cursor;
      int unsigned accepted_here;
      longint e_edge;
      kw_expect frame_records[$];
      kw_global g = fr.global_cfg;
      bit fcs;

      if (fr.beats_sent == 0) return;
      flen = fr.data.bytes.size();
      if (fr.beats_sent < fr.beats()) flen = fr.beats_sent * BeatBytes;
      b = new[flen];
      for (int i = 0; i < flen; i++) b[i] = fr.data.bytes[i];
      e_edge = fr.beat_edge[fr.beats_sent-1];
      frame_end = e_edge;
      fcs = fr.data.fcs && fr.beats_sent == fr.beats();
      if (!skip_rx) count[CNT_RX_FRAMES]++;
      if (fcs && !skip_rx) count[CNT_RX_FCS_ERRORS]++;

      // Parse
      pass = fr.beats_sent > 1;
      h = 14;
      if (pass && flen >= 14 && get16(b, 12) == 16'h8100) h = 18;
      if (pass && (flen < h || get16(b, h - 2) != 16'h0800)) pass = 0;
      if (pass && flen < h + 1) pass = 0;
      if (pass) begin
        ihl = b[h] & 8'h0F;
        if ((b[h] >> 4) != 4 || ihl < 5) pass = 0;
      end
      if (pass) begin
        u = h + 4 * ihl;
        if (flen < u + 8) pass = 0;
      end
      if (pass) begin
        sum = 0;
        for (int i = 0; i < 2 * ihl; i++) sum += get16(b, h + 2 * i);
        while (sum[31:16] != 0) sum = sum[15:0] + sum[31:16];
        if (sum[15:0] != 16'hFFFF) pass = 0;
        if ((get16(b, h + 6) & 16'h3FFF) != 0) pass = 0;
        if (b[h+9] != 17) pass = 0;
        dst = {b[h+16], b[h+17], b[h+18], b[h+19]};
        dport = get16(b, u + 2);
        udp_len = get16(b, u + 4);
        if (udp_len < 8) pass = 0;
      end
      if (!pass) begin
        if (!skip_rx) count[CNT_RX_DISCARDED]++;
        skipped_frame = 2;
        return;
      end

      // Filter
      pass = 0;
      for (int k = 0; k < Filters; k++)
        if (g.filter_en[k] && (!g.filter_port_en[k] || g.filter_port[k] == dport) &&
            (!g.filter_group_en[k] || g.filter_group[k] == dst))
          pass = 1;
      if (!pass) begin
        if (!skip_rx) count[CNT_RX_FILTERED]++;
        skipped_frame = 1;
        return;
      end
      if (flen < u + udp_len && !skip_rx) count[CNT_RX_TRUNCATED]++;
      if (rx_only) return;

      // Delineate
      p_len = udp_len - 8;
      q_len = flen - (u + 8);
      if (q_len > p_len) q_len = p_len;
      cursor = g.hdr_len;
      accepted_here = 0;
      while (1) begin
        int field;
        int m;
        int unsigned present;
        if (cursor >= p_len || cursor >= q_len) break;
        if (accepted_here == MaxMessages) begin
          count[CNT_MSG_REJECTED]++;
          break;
        end
        if (cursor + MinMessage > q_len) begin
          count[CNT_MSG_REJECTED]++;
          break;
        end
        begin
          int unsigned at = u + 8 + cursor + g.len_offset;
          byte unsigned first = b[at];
          // Offset 16 is never read, so a wide field at offset 15 takes 0 there
          byte unsigned second = (g.len_offset < 15 && at + 1 < flen) ? b[at+1] : 8'd0;
          field = g.len_wide ? (g.len_be ? {first, second} : {second, first}) : int'(first);
        end
        m = field + g.len_adjust;
        if (m < int'(MinMessage)) begin
          count[CNT_MSG_REJECTED]++;
          break;
        end
        present = cursor + m;
        if (present > p_len) present = p_len;
        if (present > q_len) present = q_len;
        present -= cursor;
        count[CNT_MSG_ACCEPTED]++;
        accepted_here++;
        process_message(fr, b, u + 8 + cursor, m, present, frame_records);
        cursor += m;
      end

      // A frame cut by a reset has no last beat, so its updates never take effect
      end_frame(!fcs && fr.beats_sent == fr.beats());

      // Errored frame: suppress late outcomes and retract the early records
      if (fcs) begin
        kw_expect early[$];
        foreach (frame_records[i]) begin
          if (frame_records[i].due >= e_edge + 4) begin
            count[CNT_DROP_FCS]++;
            cover_outcome(OUTCOME_FCS);
          end else begin
            early.push_back(frame_records[i]);
          end
        end
        cover_errored_frame(early.size(), frame_records.size() - early.size(),
                            early.size() > 0 ? int'(29'(early[$].rec[63:35] - early[0].rec[63:35])) + 1 : 0);
        frame_records = early;
        if (early.size() > 0) begin
          kw_expect r = new();
          bit [28:0] first = early[0].rec[63:35];
          bit [28:0] last = early[$].rec[63:35];
          r.rec = {fr.data.timestamp, first, 22'd0, 8'(last - first + 1), 2'd0, 1'b0, KIND_RETRACT};
          r.due = e_edge + 4;
          r.outcome_edge = e_edge;
          r.lag = e_edge - fr.capture_edge(fr.beats_sent - 1);
          r.frame_number = fr.number;
          frame_records.push_back(r);
          count[CNT_RETRACTS]++;
        end
      end
      foreach (frame_records[i]) begin
        kw_expect r = frame_records[i];
        if (r.rec[1:0] == KIND_DECISION) count[CNT_DEC_PASS+r.rec[4:3]]++;
        if (r.rec[1:0] == KIND_FLAGGED) count[CNT_FLAGGED_PASS]++;
        if (r.rec[1:0] == KIND_DECISION) cover_outcome(OUTCOME_DECISION);
        if (r.rec[1:0] == KIND_FLAGGED) cover_outcome(OUTCOME_FLAGGED);
        expected.push_back(r);
      end
    endfunction

    // Drop outcomes are kept as records with kind 3 until the FCS pass
    function void process_message(kw_frame fr, byte unsigned b[], int unsigned base, int m, int unsigned present,
                                  ref kw_expect frame_records[$]);
      int unsigned s = seq;
      kw_swap_point sp;
      kw_ctx_cfg c;
      int t;
      longint end_edge;
      longint accept_edge;
      int unsigned tb;
      kw_expect acc = new();
      seq = (seq + 1) % (1 << SequenceWidth);
      messages++;
      end_edge = fr.beat_edge[(base + present - 1) / BeatBytes];
      accept_edge = fr.beat_edge[(base + MinMessage - 1) / BeatBytes];
      acc.accept_edge = accept_edge;
      acc.first_edge = fr.beat_edge[base / BeatBytes];
      acc.end_edge = end_edge;
      acc.frame_edge = fr.beat_edge[fr.beats_sent-1];
      acc.frame_number = fr.number;
      acc.rec[63:35] = 29'(s);
      accepted.push_back(acc);
      sp = context_for(s);
      cover_start(base, fr.global_cfg.type_offset);
      cover_context(fr.number, sp == null ? -1 : int'(sp.ctx));
      cover_message_beats(fr.number, base / BeatBytes, (base + present - 1) / BeatBytes, sp == null ? -1 : int'(sp.ctx));
      if (sp != null && sp.seq == s) cover_swap_message(skipped_frame);
      skipped_frame = 0;
      if (sp == null) begin
        drop(fr, CNT_DROP_NO_MODEL, end_edge, frame_records);
        return;
      end
      c = sp.image.decode();
      tb = b[base+fr.global_cfg.type_offset];
      t = -1;
      for (int i = Types - 1; i >= 0; i--) if (c.type_en[i] && c.type_code[i] == tb) t = i;
      if (t < 0) begin
        drop(fr, CNT_DROP_UNKNOWN, end_edge, frame_records);
        return;
      end
      cover_truncation(present < m, present > c.desc_off[t][c.type_trig[t]] + c.desc_len[t][c.type_trig[t]] - 1);
      evaluate(fr, b, base, present, s, sp.ctx, c, t, end_edge, frame_records);
    endfunction

    function void drop(kw_frame fr, int unsigned counter, longint outcome_edge, ref kw_expect frame_records[$]);
      if (accepted.size() > 0) accepted[$].reason = counter;
      // Drops wait for the FCS check like records, then count in their own counter
      if (fr.data.fcs && fr.beats_sent == fr.beats() && outcome_edge + Latency >= fr.beat_edge[fr.beats_sent-1] + 4)
        count[CNT_DROP_FCS]++;
      else count[counter]++;
      if (fr.data.fcs && fr.beats_sent == fr.beats() && outcome_edge + Latency >= fr.beat_edge[fr.beats_sent-1] + 4)
        cover_outcome(OUTCOME_FCS);
      else if (counter == CNT_DROP_NO_MODEL) cover_outcome(OUTCOME_NO_MODEL);
      else if (counter == CNT_DROP_UNKNOWN) cover_outcome(OUTCOME_UNKNOWN_TYPE);
      else if (counter == CNT_DROP_NO_KEY) cover_outcome(OUTCOME_NO_KEY);
      else cover_outcome(OUTCOME_CAM_MISS);
    endfunction

    static function bit [64:0] field_value(byte unsigned b[], int unsigned at, int unsigned len, bit be, bit sgn);
      bit [63:0] raw = 0;
      bit [64:0] v;
      for (int i = 0; i < len; i++) begin
        if (be) raw = (raw << 8) | 64'(b[at+i]);
        else raw |= 64'(b[at+i]) << (8 * i);
      end
      v = {1'b0, raw};
      if (sgn && raw[8*len-1]) for (int i = 8 * len; i < 65; i++) v[i] = 1'b1;
      return v;
    endfunction

    static function int saturate_score(int raw);
      if (raw > (1 << 21) - 1) return (1 << 21) - 1;
      if (raw < -(1 << 21)) return -(1 << 21);
      return raw;
    endfunction

    // Raw score of a message from its fields and the state words it read; quiet leaves coverage alone
    static function int score_of(kw_ctx_cfg c, bit [64:0] value[Descs], bit feat_present[Features],
                                 bit [63:0] words[StateWords], bit quiet);
      int feat_value[Features];
      int unsigned bin[Features];
      int score;
      for (int f = 0; f < Features; f++) begin
        bit signed [66:0] x;
        bit signed [66:0] sv;
        if (!feat_present[f]) continue;
        x = {{2{value[c.feat_desc[f]][64]}}, value[c.feat_desc[f]]};
        sv = c.feat_state[f] ? {{3{words[c.feat_word[f]][63]}}, words[c.feat_word[f]]} : '0;
        x = x - sv - 67'(signed'(c.feat_offset[f]));
        x = x >>> c.feat_shift[f];
        if (x > 67'sd32767) feat_value[f] = 32767;
        else if (x < -67'sd32768) feat_value[f] = -32768;
        else feat_value[f] = int'(x);
        if (!quiet) cover_feature(x > 67'sd32767 ? 1 : x < -67'sd32768 ? -1 : 0);
        bin[f] = 0;
        foreach (c.thresholds[f][j]) if (c.thresholds[f][j] <= feat_value[f]) bin[f]++;
      end
      score = c.bias;
      for (int tr = 0; tr < Cfg.trees; tr++) begin
        int unsigned n = 0;
        for (int step = 0; step < Cfg.depth; step++) begin
          int unsigned f = c.node_feat[tr][n];
          bit right = feat_present[f] ? (bin[f] > c.node_rank[tr][n]) : c.node_right[tr][n];
          if (!quiet) cover_node(feat_present[f], right);
          n = 2 * n + 1 + int'(right);
        end
        score += c.leaf[tr][n-TreeNodes];
      end
      return score;
    endfunction

    function void evaluate(kw_frame fr, byte unsigned b[], int unsigned base, int unsigned present, int unsigned s,
                           int unsigned ctx, kw_ctx_cfg c, int t, longint end_edge, ref kw_expect frame_records[$]);
      bit delivered[Descs];
      bit [64:0] value[Descs];
      int unsigned beat_of[Descs];
      int unsigned desc_end[Descs];
      bit feat_present[Features];
      int unsigned key_d = c.type_key[t];
      int unsigned trig_d = c.type_trig[t];
      bit key_ok;
      bit trig_ok;
      longint k_edge;
      longint outcome_edge;
      int inst;
      int buy;
      int sell;
      int score;
      int raw_score;
      bit discard;
      bit [63:0] words[StateWords];
      bit [63:0] other_words[StateWords];
      kw_read_side_e read_side;
      kw_expect r;

      // Field lanes
      for (int d = 0; d < Descs; d++) begin
        delivered[d] = 0;
        desc_end[d] = c.desc_off[t][d] + c.desc_len[t][d] - 1;
        beat_of[d] = (base + desc_end[d]) / BeatBytes;
      end
      for (int d = 0; d < Descs; d++) begin
        int unsigned ahead = 0;
        if (!c.desc_en[t][d] || desc_end[d] >= present) continue;
        for (int o = 0; o < Descs; o++) begin
          if (o == d || !c.desc_en[t][o] || desc_end[o] >= present || beat_of[o] != beat_of[d]) continue;
          if (desc_end[o] < desc_end[d] || (desc_end[o] == desc_end[d] && o < d)) ahead++;
        end
        if (ahead < Cfg.field_lanes) begin
          delivered[d] = 1;
          value[d] = field_value(b, base + c.desc_off[t][d], c.desc_len[t][d], c.desc_be[t][d], c.desc_signed[t][d]);
        end else begin
          count[CNT_FIELD_OVERFLOW]++;
          if (d == key_d || d == trig_d)
            error($sformatf("stimulus: key or trigger of type %0d without a lane (seq %0d)", t, s));
        end
      end
      key_ok = delivered[key_d];
      trig_ok = delivered[trig_d];

      // Feature lanes
      for (int f = 0; f < Features; f++) begin
        int unsigned d = c.feat_desc[f];
        feat_present[f] = c.feat_en[f] && delivered[d] && desc_end[d] <= desc_end[trig_d] &&
            (!c.feat_state[f] || desc_end[d] >= desc_end[key_d]);
      end
      for (int f = 0; f < Features; f++) begin
        int unsigned ahead = 0;
        if (!feat_present[f]) continue;
        for (int g = 0; g < f; g++) if (feat_present[g] && beat_of[c.feat_desc[g]] == beat_of[c.feat_desc[f]]) ahead++;
        if (ahead >= Cfg.feature_lanes) count[CNT_FEATURE_OVERFLOW]++;
      end
      begin
        bit keep[Features];
        for (int f = 0; f < Features; f++) begin
          int unsigned ahead = 0;
          for (int g = 0; g < f; g++) if (feat_present[g] && beat_of[c.feat_desc[g]] == beat_of[c.feat_desc[f]]) ahead++;
          keep[f] = feat_present[f] && ahead < Cfg.feature_lanes;
        end
        feat_present = keep;
      end

      // Outcome beat
      outcome_edge = trig_ok ? fr.beat_edge[beat_of[trig_d]] : end_edge;
      begin
        int first_beat = -1;
        for (int d = 0; d < Descs; d++)
          if (delivered[d] && (first_beat < 0 || int'(beat_of[d]) < first_beat)) first_beat = beat_of[d];
        cover_beats(fr.number, first_beat, trig_ok ? int'(beat_of[trig_d]) : -1);
      end
      if (!key_ok) begin
        drop(fr, CNT_DROP_NO_KEY, end_edge, frame_records);
        return;
      end
      k_edge = fr.beat_edge[beat_of[key_d]];
      // The key is zero-extended whatever the descriptor's sign flag says
      inst = lookup_at(field_value(b, base + c.desc_off[t][key_d], c.desc_len[t][key_d], c.desc_be[t][key_d], 1'b0)
                       [63:0], k_edge, buy, sell);
      if (inst < 0) begin
        drop(fr, CNT_DROP_CAM_MISS, outcome_edge, frame_records);
        return;
      end

      // Features, bins and trees
      read_state(inst, words, read_side, other_words);
      raw_score = score_of(c, value, feat_present, words, 1'b0);
      cover_score(raw_score > (1 << 21) - 1 ? 1 : raw_score < -(1 << 21) ? -1 : 0);
      score = saturate_score(raw_score);
      accepted[$].read_side = read_side;
      if (read_side != READ_PLAIN)
        accepted[$].read_side_matters = trig_ok && saturate_score(score_of(c, value, feat_present, other_words, 1'b1))
            != score;

      // State update at message end, held until the frame's last beat
      discard = update_discarded(inst, k_edge, frame_end);
      cover_update(inst, k_edge, end_edge, discard);
      begin
        bit [63:0] next[StateWords];
        bit changed = 0;
        kw_held_update h;
        for (int w = 0; w < StateWords; w++) begin
          int unsigned op = c.upd_op[t][w];
          int unsigned d = c.upd_desc[t][w];
          bit [63:0] v = value[d][63:0];
          next[w] = words[w];
          case (op)
            1: if (delivered[d]) next[w] = v;
            2: if (delivered[d]) next[w] = words[w] + v;
            3: if (delivered[d]) next[w] = words[w] - v;
            4: next[w] = words[w] + 1;
            5: next[w] = 0;
            default: ;
          endcase
          if (next[w] != words[w]) changed = 1;
        end
        if (discard && changed) lost_updates++;

        // Keep the newest words for later messages of the frame. The held updates of one entry
        // since its last commit are either all kept or all discarded.
        if (held.exists(inst)) begin
          h = held[inst];
          if (h.discard != discard)
            error($sformatf("model: seq %0d on instrument %0d, discard %0d after a held update with discard %0d",
                            s, inst, discard, h.discard));
        end else begin
          h = new();
          held[inst] = h;
        end
        h.words = next;
        h.discard = discard;
        h.late = discard && !commit_between(inst, k_edge, end_edge);
      end

      // Record
      accepted[$].reason = trig_ok ? CNT_DEC_PASS : CNT_FLAGGED_PASS;
      r = new();
      r.outcome_edge = outcome_edge;
      r.lag = outcome_edge - fr.capture_edge(trig_ok ? beat_of[trig_d] : (base + present - 1) / BeatBytes);
      r.due = outcome_edge + Latency;
      r.frame_number = fr.number;
      r.raw_score = raw_score;
      r.buy = buy;
      r.sell = sell;
      if (trig_ok) begin
        bit [1:0] action = (score >= buy) ? ACTION_BUY : (score <= sell) ? ACTION_SELL : ACTION_PASS;
        r.rec = {fr.data.timestamp, 29'(s), 22'(score), 8'(inst), action, 1'(ctx), KIND_DECISION};
        decisions++;
      end else begin
        r.rec = {fr.data.timestamp, 29'(s), 22'd0, 8'(inst), 2'd0, 1'(ctx), KIND_FLAGGED};
      end
      if (trace > 0) begin
        trace--;
        $display("[model] seq %0d type %0d inst %0d score %0d due %0d", s, t, inst, score, r.due);
      end
      frame_records.push_back(r);
    endfunction
  endclass

  // Stream driver, advanced once per clock edge
  class kw_stream_driver;
    kw_frame queue[$];
    kw_frame sent[$];
    kw_frame current;
    int unsigned beat;
    int unsigned gap_left;
    bit loaded;
    kw_global global_now;
    kw_rng rng;
    kw_action fired[$];
    longint beats_total;
    int unsigned frames_total;

    bit valid;
    bit [127:0] data;
    bit [15:0] keep;
    bit last;
    bit [63:0] user;

    function new(kw_rng rng);
      this.rng = rng;
    endfunction

    function bit idle();
      return queue.size() == 0 && current == null;
    endfunction

    // Forget the frame in progress, for a reset
    function void abandon();
      if (current != null && beat > 0) current = null;
      valid = 0;
      loaded = 0;
    endfunction

    function void tick(longint edge_now, bit ready);
      // Hold a beat that is not taken, data and user bits included, as AXI4-Stream requires
      if (valid && !ready) return;
      if (valid && ready) begin
        current.beat_edge[beat] = edge_now;
        current.beats_sent = beat + 1;
        if (beat == 0) begin
          current.global_cfg = global_now;
          current.number = frames_total;
          frames_total++;
          sent.push_back(current);
        end
        foreach (current.data.actions[i]) if (current.data.actions[i].beat == beat) fired.push_back(current.data.actions[i]);
        beats_total++;
        if (last) begin
          current = null;
          loaded = 0;
        end else beat++;
      end
      if (current == null && queue.size() > 0) begin
        current = queue.pop_front();
        beat = 0;
        gap_left = current.data.gap;
        loaded = 1;
      end
      valid = 0;
      if (current == null) return;
      if (gap_left > 0) begin
        gap_left--;
        return;
      end
      if (beat == 0 && edge_now + 1 < current.earliest) return;
      valid = 1;
      data = '0;
      keep = '0;
      for (int i = 0; i < BeatBytes; i++) begin
        int unsigned at = BeatBytes * beat + i;
        if (at < current.data.bytes.size()) begin
          data[8*i+:8] = current.data.bytes[at];
          keep[i] = 1;
        end else data[8*i+:8] = 8'(rng.next());
      end
      last = (beat + 1 == current.beats());
      user = rng.next();
      if (beat == 0) user = current.data.timestamp;
      if (last) user[0] = current.data.fcs;
    endfunction
  endclass

  // AXI4-Lite request
  class kw_axil_req;
    bit write;
    bit [17:0] addr;
    bit [31:0] data;
    bit [3:0] strb;
    bit [1:0] resp;
    bit [31:0] rdata;
    bit done;
    longint w_edge;
    longint b_edge;
    longint a_edge;
    longint issued;
    // First edge at which the write's bvalid was sampled high
    longint bvalid_edge = -1;

    // Request whose response this one waits for. It is issued at the edge of that response, so its
    // valid is high at the next edge, the first at which a master may follow the response.
    kw_axil_req after;

    // Cycles from issue to the first address or data valid
    int unsigned addr_delay;
    int unsigned data_delay;
    bit addr_done;
    bit data_done;

    // Edge at which both address and data of a write had been transferred
    function longint accept_edge();
      return (a_edge > w_edge) ? a_edge : w_edge;
    endfunction
  endclass

  // AXI4-Lite master, advanced once per clock edge. By default it keeps one write and one read in
  // flight and holds bready and rready high; max_writes, max_reads and the stall settings widen it.
  class kw_axil_driver;
    kw_axil_req wq[$];
    kw_axil_req rq[$];
    kw_axil_req wcur;
    kw_axil_req rcur;
    string error;

    // Requests by channel, oldest first
    kw_axil_req aw_wait[$];
    kw_axil_req w_wait[$];
    kw_axil_req b_wait[$];
    kw_axil_req ar_wait[$];
    kw_axil_req r_wait[$];

    int unsigned max_writes = 1;
    int unsigned max_reads = 1;

    // Random low stretches of bready and rready, off without an rng
    kw_rng rng;
    int unsigned stall_pct;
    int unsigned stall_max = 1;
    int unsigned b_stall;
    int unsigned r_stall;
    bit hold_bready;
    bit hold_rready;

    bit awvalid;
    bit [17:0] awaddr;
    bit wvalid;
    bit [31:0] wdata;
    bit [3:0] wstrb;
    bit arvalid;
    bit [17:0] araddr;
    bit bready = 1;
    bit rready = 1;

    // ARM writes with bit 0 set that got OKAY since the last reset
    bit [17:0] arm_addr;
    int unsigned arms_taken;

    // Forget the requests in flight, for a reset; the ARM count restarts with the block
    function void abandon();
      arms_taken = 0;
      wcur = null;
      rcur = null;
      wq.delete();
      rq.delete();
      aw_wait.delete();
      w_wait.delete();
      b_wait.delete();
      ar_wait.delete();
      r_wait.delete();
      awvalid = 0;
      wvalid = 0;
      arvalid = 0;
    endfunction

    function bit idle();
      return wq.size() == 0 && rq.size() == 0 && b_wait.size() == 0 && r_wait.size() == 0;
    endfunction

    function void set_error(string text);
      if (error == "") error = text;
    endfunction

    function bit stall_ready(ref int unsigned left, input bit hold);
      if (hold) return 0;
      if (rng == null || stall_pct == 0) return 1;
      if (left > 0) begin
        left--;
        return 0;
      end
      if (rng.chance(stall_pct)) begin
        left = rng.below(stall_max);
        return 0;
      end
      return 1;
    endfunction

    function void tick(longint edge_now, bit awready, bit wready, bit bvalid, bit [1:0] bresp, bit arready,
                       bit rvalid, bit [31:0] rdata, bit [1:0] rresp);
      // Take the handshakes of this edge
      if (awvalid && awready) begin
        aw_wait[0].addr_done = 1;
        aw_wait[0].a_edge = edge_now;
        void'(aw_wait.pop_front());
      end
      if (wvalid && wready) begin
        w_wait[0].data_done = 1;
        w_wait[0].w_edge = edge_now;
        void'(w_wait.pop_front());
      end
      if (bvalid && b_wait.size() > 0 && b_wait[0].bvalid_edge < 0) b_wait[0].bvalid_edge = edge_now;
      if (bvalid && b_wait.size() == 0) set_error("write response without a write");
      else if (bvalid && bready) begin
        kw_axil_req req = b_wait.pop_front();
        if (!(req.addr_done && req.data_done)) set_error("write response before address and data");
        req.resp = bresp;
        req.b_edge = edge_now;
        req.done = 1;
        if (req.addr == arm_addr && req.data[0] && bresp == 2'b00) arms_taken++;
      end
      if (arvalid && arready) begin
        ar_wait[0].addr_done = 1;
        ar_wait[0].a_edge = edge_now;
        void'(ar_wait.pop_front());
      end
      if (rvalid && r_wait.size() == 0) set_error("read data without a read");
      else if (rvalid && rready) begin
        kw_axil_req req = r_wait.pop_front();
        if (!req.addr_done) set_error("read data before address");
        req.resp = rresp;
        req.rdata = rdata;
        req.b_edge = edge_now;
        req.done = 1;
      end

      // Issue new requests
      if (b_wait.size() < max_writes && wq.size() > 0 && (wq[0].after == null || wq[0].after.done)) begin
        kw_axil_req req = wq.pop_front();
        req.issued = edge_now;
        aw_wait.push_back(req);
        w_wait.push_back(req);
        b_wait.push_back(req);
      end
      if (r_wait.size() < max_reads && rq.size() > 0 && (rq[0].after == null || rq[0].after.done)) begin
        kw_axil_req req = rq.pop_front();
        req.issued = edge_now;
        ar_wait.push_back(req);
        r_wait.push_back(req);
      end
      wcur = (b_wait.size() > 0) ? b_wait[0] : null;
      rcur = (r_wait.size() > 0) ? r_wait[0] : null;

      // Drive the channels for the next edge
      awvalid = aw_wait.size() > 0 && edge_now >= aw_wait[0].issued + aw_wait[0].addr_delay;
      if (awvalid) awaddr = aw_wait[0].addr;
      wvalid = w_wait.size() > 0 && edge_now >= w_wait[0].issued + w_wait[0].data_delay;
      if (wvalid) begin
        wdata = w_wait[0].data;
        wstrb = w_wait[0].strb;
      end
      arvalid = ar_wait.size() > 0 && edge_now >= ar_wait[0].issued + ar_wait[0].addr_delay;
      if (arvalid) araddr = ar_wait[0].addr;
      bready = stall_ready(b_stall, hold_bready);
      rready = stall_ready(r_stall, hold_rready);
    endfunction
  endclass

  // Record monitor
  class kw_monitor;
    kw_expect dec[$];
    kw_expect log[$];

    function void sample(longint edge_now, bit dec_valid, bit [127:0] dec_data, bit log_valid, bit log_ready,
                         bit [127:0] log_data);
      if (dec_valid) begin
        kw_expect r = new();
        r.rec = dec_data;
        r.due = edge_now;
        dec.push_back(r);
      end
      if (log_valid && log_ready) begin
        kw_expect r = new();
        r.rec = log_data;
        r.due = edge_now;
        log.push_back(r);
      end
    endfunction
  endclass

  function automatic string rec_text(bit [127:0] r);
    int score = int'(signed'(r[34:13]));
    return $sformatf("ts %h seq %0d score %0d inst %0d action %0d ctx %0d kind %0d", r[127:64], r[63:35],
                     score, r[12:5], r[4:3], r[2], r[1:0]);
  endfunction

  // Scoreboard: records, latency, log copy
  class kw_scoreboard;
    string errors[$];
    longint lat_min;
    longint lat_max;
    int unsigned lat_count;
    int unsigned checked;
    int unsigned retracts_at_e4;
    int unsigned log_dropped;

    // Records of copies that waited in a line buffer, and their longest wait
    int unsigned waited;
    longint longest_wait;

    function void error(string text);
      if (errors.size() < 20) errors.push_back(text);
      if (errors.size() <= 10) $display("[scoreboard] %s", text);
    endfunction

    // Observed records must equal the expected ones, field by field and edge by edge
    function void compare(kw_expect exp[$], kw_expect obs[$], longint cutoff = -1);
      int unsigned n_exp = 0;
      int unsigned n_obs = 0;
      lat_min = 1 << 30;
      lat_max = -1;
      lat_count = 0;
      waited = 0;
      longest_wait = 0;
      foreach (exp[i]) if (cutoff < 0 || exp[i].due < cutoff) n_exp++;
      foreach (obs[i]) if (cutoff < 0 || obs[i].due < cutoff) n_obs++;
      for (int i = 0; i < n_exp && i < n_obs; i++) begin
        kw_expect e = exp[i];
        kw_expect o = obs[i];
        if (e.rec != o.rec) begin
          error($sformatf("record %0d differs at edge %0d\n  expected %s (due %0d)\n  observed %s", i, o.due,
                          rec_text(e.rec), e.due, rec_text(o.rec)));
          if (e.rec[63:35] != o.rec[63:35] || e.rec[1:0] != o.rec[1:0]) break;
          continue;
        end
        // A copy that waited leaves its wait later than L, or 4, after its beat at the port
        if (e.lag > 0) begin
          waited++;
          if (e.lag > longest_wait) longest_wait = e.lag;
        end
        if (e.rec[1:0] != KIND_RETRACT && e.lag == 0) begin
          longint l = o.due - e.outcome_edge;
          if (l < lat_min) lat_min = l;
          if (l > lat_max) lat_max = l;
          lat_count++;
        end else if (e.rec[1:0] == KIND_RETRACT && o.due == e.outcome_edge + 4) begin
          retracts_at_e4++;
        end
        if (e.due != o.due)
          error($sformatf("record %0d (seq %0d kind %0d) at edge %0d, due at %0d", i, o.rec[63:35], o.rec[1:0],
                          o.due, e.due));
        checked++;
      end
      if (n_exp != n_obs) begin
        error($sformatf("%0d records expected, %0d observed", n_exp, n_obs));
        if (n_obs > n_exp) error($sformatf("first extra record: %s at %0d", rec_text(obs[n_exp].rec), obs[n_exp].due));
        else error($sformatf("first missing record: %s due %0d", rec_text(exp[n_obs].rec), exp[n_obs].due));
      end
    endfunction

    // The log is the record stream less copies dropped while its FIFO held 16 entries; a pop at the
    // same edge does not make room
    function void compare_log(kw_expect dec[$], kw_expect log[$], int unsigned depth);
      int unsigned li = 0;
      int unsigned pushed = 0;
      int unsigned popped_before = 0;
      log_dropped = 0;
      foreach (dec[i]) begin
        int unsigned occupancy;
        while (popped_before < log.size() && log[popped_before].due < dec[i].due) popped_before++;
        occupancy = pushed - popped_before;
        if (li < log.size() && log[li].rec == dec[i].rec && log[li].due > dec[i].due) begin
          if (occupancy >= depth)
            error($sformatf("log copy of seq %0d kept at edge %0d with %0d entries held", dec[i].rec[63:35],
                            dec[i].due, occupancy));
          li++;
          pushed++;
        end else begin
          log_dropped++;
          if (occupancy < depth)
            error($sformatf("log copy of seq %0d dropped at edge %0d with %0d entries held", dec[i].rec[63:35],
                            dec[i].due, occupancy));
        end
      end
      if (li != log.size()) error($sformatf("log has %0d transfers, %0d match records", log.size(), li));
    endfunction
  endclass

endpackage
