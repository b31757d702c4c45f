// Kawau-GBDT top-level testbench

module tb_top;
  import kw_pkg::*;
  import kw_tb_pkg::*;
  import kw_cover_pkg::*;

  // Ports of the block
  logic                      clk;
  logic                      rst_n;
  logic                      s_axis_tvalid;
  logic                      s_axis_tready;
  logic [     DataWidth-1:0] s_axis_tdata;
  logic [     BeatBytes-1:0] s_axis_tkeep;
  logic                      s_axis_tlast;
  logic [TimestampWidth-1:0] s_axis_tuser;
  logic                      s_axis_b_tvalid;
  logic                      s_axis_b_tready;
  logic [     DataWidth-1:0] s_axis_b_tdata;
  logic [     BeatBytes-1:0] s_axis_b_tkeep;
  logic                      s_axis_b_tlast;
  logic [TimestampWidth-1:0] s_axis_b_tuser;
  logic                      m_dec_valid;
  logic [   RecordWidth-1:0] m_dec_data;
  logic                      m_log_tvalid;
  logic                      m_log_tready;
  logic [   RecordWidth-1:0] m_log_tdata;
  logic                      m_log_tlast;
  logic                      s_axil_awvalid;
  logic                      s_axil_awready;
  logic [ AxilAddrWidth-1:0] s_axil_awaddr;
  logic [               2:0] s_axil_awprot;
  logic                      s_axil_wvalid;
  logic                      s_axil_wready;
  logic [ AxilDataWidth-1:0] s_axil_wdata;
  logic [               3:0] s_axil_wstrb;
  logic                      s_axil_bvalid;
  logic                      s_axil_bready;
  logic [               1:0] s_axil_bresp;
  logic                      s_axil_arvalid;
  logic                      s_axil_arready;
  logic [ AxilAddrWidth-1:0] s_axil_araddr;
  logic [               2:0] s_axil_arprot;
  logic                      s_axil_rvalid;
  logic                      s_axil_rready;
  logic [ AxilDataWidth-1:0] s_axil_rdata;
  logic [               1:0] s_axil_rresp;
  logic                      irq;

  kw_top #(
      .CFG(Cfg)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_b_tvalid(s_axis_b_tvalid),
      .s_axis_b_tready(s_axis_b_tready),
      .s_axis_b_tdata (s_axis_b_tdata),
      .s_axis_b_tkeep (s_axis_b_tkeep),
      .s_axis_b_tlast (s_axis_b_tlast),
      .s_axis_b_tuser (s_axis_b_tuser),
      .m_dec_valid   (m_dec_valid),
      .m_dec_data    (m_dec_data),
      .m_log_tvalid  (m_log_tvalid),
      .m_log_tready  (m_log_tready),
      .m_log_tdata   (m_log_tdata),
      .m_log_tlast   (m_log_tlast),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq)
  );

  // Reset and handshake rules at the ports, in every test
  kw_port_checks port_checks (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_b_tvalid(s_axis_b_tvalid),
      .s_axis_b_tready(s_axis_b_tready),
      .s_axis_b_tdata (s_axis_b_tdata),
      .s_axis_b_tlast (s_axis_b_tlast),
      .m_dec_valid   (m_dec_valid),
      .m_log_tvalid  (m_log_tvalid),
      .m_log_tready  (m_log_tready),
      .m_log_tdata   (m_log_tdata),
      .m_log_tlast   (m_log_tlast),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq)
  );

  // Testbench objects
  kw_rng           rng;
  kw_rng           model_rng;
  kw_rng           traffic_rng;
  kw_traffic_shape shape;
  kw_feed          feed;
  kw_item          items[$];
  kw_stream_driver stream;
  kw_stream_driver stream_b;
  kw_rng           line_b_rng;
  kw_axil_driver   axil;
  kw_monitor       monitor;
  kw_model         model;
  kw_scoreboard    board;
  kw_image         copy_img[2];
  bit              copy_known[2];
  int unsigned     active_copy;
  bit              model_valid;
  bit [31:0]       prev_crc;

  string           test_name;
  string           feed_path;
  string           frames_path;
  int unsigned     seed;
  longint          edge_count;
  longint          max_cycles;
  bit              finished;
  int unsigned     log_ready_pct;
  bit              log_hold;
  bit              in_reset;
  int unsigned     since_rise;
  int unsigned     low_edges;
  longint          first_ready_edge;
  longint          first_ar_edge;
  longint          reset_edge;
  int unsigned     swap_count;
  int unsigned     arm_failures;
  int unsigned     swaps_wanted;
  int unsigned     fresh_every;
  bit              traffic_done;
  bit              action_running;
  bit              loop_frames;
  longint          progress_step;

  // Frames queued ahead of the driver, and a frame that swap_drain places to start at an edge
  int unsigned     queue_limit = 64;
  kw_frame_data    placed_frame;
  longint          placed_start = -1;

  // End of test
  function automatic void fail(string reason);
    if (finished) return;
    finished = 1;
    $display("TEST FAILED %s: %s", test_name, reason);
    $fatal(0);
  endfunction

  function automatic void pass();
    if (finished) return;
    finished = 1;
    $display("TEST PASSED %s", test_name);
    $finish;
  endfunction

  // Clock, first rising edge at time 3
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  // Sample and drive every port at each edge
  always @(posedge clk) begin
    longint now;
    now = edge_count;
    edge_count <= edge_count + 1;

    // Ports stay quiet while the block is in reset
    // The first edge of the power-on reset only applies it
    if (!rst_n) in_reset = 1;
    if (!rst_n) begin
      since_rise = 0;
      if (low_edges < 1000) low_edges++;
    end else begin
      if (since_rise < 1000) since_rise++;
      low_edges = 0;
    end
    if (in_reset && ((!rst_n && low_edges > 1) || (rst_n && since_rise <= 2))) begin
      if (s_axis_tready !== 1'b0 || s_axis_b_tready !== 1'b0 || s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0 ||
          s_axil_arready !== 1'b0 || s_axil_bvalid !== 1'b0 || s_axil_rvalid !== 1'b0 ||
          m_dec_valid !== 1'b0 || m_log_tvalid !== 1'b0 || irq !== 1'b0)
        fail($sformatf("a port is active during reset at edge %0d", now));
    end
    if (!rst_n) first_ar_edge = -1;
    else if (first_ar_edge < 0 && since_rise > 2 && s_axil_arready === 1'b1) first_ar_edge = now;
    if (in_reset && rst_n && since_rise > 2 && s_axis_tready === 1'b1) begin
      in_reset = 0;
      first_ready_edge = now;
    end
    if (in_reset && rst_n && since_rise > 6) fail("s_axis_tready still low 6 cycles after reset");
    if (!in_reset && s_axis_b_tready !== 1'b1) fail($sformatf("s_axis_b_tready low outside reset at edge %0d", now));

    // Outputs are not sampled while the block is in reset
    if (in_reset) begin
      stream.tick(now, 1'b0);
      stream_b.tick(now, 1'b0);
      axil.tick(now, 1'b0, 1'b0, 1'b0, 2'b00, 1'b0, 1'b0, '0, 2'b00);
    end else begin
      monitor.sample(now, m_dec_valid === 1'b1, m_dec_data, m_log_tvalid === 1'b1, m_log_tready, m_log_tdata);
      if (m_dec_valid === 1'bx || (m_dec_valid === 1'b1 && $isunknown(m_dec_data)))
        fail($sformatf("unknown value on m_dec at edge %0d", now));
      if (m_log_tvalid === 1'b1 && m_log_tlast !== 1'b1) fail("m_log_tlast low on a transfer");
      stream.tick(now, s_axis_tready === 1'b1);
      stream_b.tick(now, s_axis_b_tready === 1'b1);
      axil.tick(now, s_axil_awready === 1'b1, s_axil_wready === 1'b1, s_axil_bvalid === 1'b1, s_axil_bresp,
                s_axil_arready === 1'b1, s_axil_rvalid === 1'b1, s_axil_rdata, s_axil_rresp);
    end
    if (axil.error != "") fail({"AXI4-Lite protocol: ", axil.error});
    if (axil.wcur != null && now - axil.wcur.issued > 4000)
      fail($sformatf("AXI4-Lite write to 0x%05h hung", axil.wcur.addr));
    if (axil.rcur != null && now - axil.rcur.issued > 4000)
      fail($sformatf("AXI4-Lite read of 0x%05h hung", axil.rcur.addr));
    if (now > max_cycles) fail($sformatf("watchdog after %0d cycles", now));
    if (progress_step > 0 && now % progress_step == 0 && now > 0)
      $display("[tb] edge %0d: %0d frames, %0d beats sent, %0d records, %0d swaps", now, stream.frames_total,
               stream.beats_total, monitor.dec.size(), swap_count);

    s_axis_tvalid  <= stream.valid;
    s_axis_tdata   <= stream.data;
    s_axis_tkeep   <= stream.keep;
    s_axis_tlast   <= stream.last;
    s_axis_tuser   <= stream.user;
    s_axis_b_tvalid <= stream_b.valid;
    s_axis_b_tdata <= stream_b.data;
    s_axis_b_tkeep <= stream_b.keep;
    s_axis_b_tlast <= stream_b.last;
    s_axis_b_tuser <= stream_b.user;
    s_axil_awvalid <= axil.awvalid;
    s_axil_awaddr  <= axil.awaddr;
    s_axil_wvalid  <= axil.wvalid;
    s_axil_wdata   <= axil.wdata;
    s_axil_wstrb   <= axil.wstrb;
    s_axil_arvalid <= axil.arvalid;
    s_axil_araddr  <= axil.araddr;
    s_axil_bready  <= axil.bready;
    s_axil_rready  <= axil.rready;
    // Draw tready per cycle from kw_rng, because randomize() per cycle would be far too slow
    m_log_tready   <= log_hold ? 1'b0 : (rng.below(100) < log_ready_pct);
  end

  // AXI4-Lite access
  task automatic axil_write(bit [17:0] addr, bit [31:0] data, output kw_axil_req req, input bit [3:0] strb = 4'hF);
    req = new();
    req.write = 1;
    req.addr = addr;
    req.data = data;
    req.strb = strb;
    axil.wq.push_back(req);
    while (!req.done) @(posedge clk);
  endtask

  task automatic axil_read(bit [17:0] addr, output kw_axil_req req);
    req = new();
    req.addr = addr;
    axil.rq.push_back(req);
    while (!req.done) @(posedge clk);
  endtask

  task automatic reg_write(kw_reg_e kind, int unsigned index, bit [31:0] data);
    kw_axil_req req;
    axil_write(reg_addr(kind, index), data, req);
    if (req.resp != 2'b00) fail($sformatf("write of 0x%05h got response %0d", req.addr, req.resp));
  endtask

  task automatic reg_read(kw_reg_e kind, int unsigned index, output bit [31:0] data);
    kw_axil_req req;
    axil_read(reg_addr(kind, index), req);
    if (req.resp != 2'b00) fail($sformatf("read of 0x%05h got response %0d", req.addr, req.resp));
    data = req.rdata;
  endtask

  task automatic expect_reg(kw_reg_e kind, int unsigned index, bit [31:0] value, string what);
    bit [31:0] data;
    reg_read(kind, index, data);
    if (data !== value) fail($sformatf("%s: read 0x%08h, expected 0x%08h", what, data, value));
  endtask

  task automatic expect_slverr_write(bit [17:0] addr, bit [31:0] data, string what, input bit [3:0] strb = 4'hF);
    kw_axil_req req;
    axil_write(addr, data, req, strb);
    if (req.resp != 2'b10) fail($sformatf("%s: write of 0x%05h got response %0d, expected SLVERR", what, addr, req.resp));
  endtask

  task automatic expect_slverr_read(bit [17:0] addr, string what);
    kw_axil_req req;
    axil_read(addr, req);
    if (req.resp != 2'b10) fail($sformatf("%s: read of 0x%05h got response %0d, expected SLVERR", what, addr, req.resp));
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Reset the block and the testbench view of it
  task automatic apply_reset(int unsigned cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    in_reset = 1;
    reset_edge = edge_count;
    wait_cycles(cycles);
    stream.abandon();
    stream_b.abandon();
    axil.abandon();
    rst_n <= 1'b1;
    model_valid = 0;
    active_copy = 0;
    swap_count = 0;
    arm_failures = 0;
    stream.global_now = new();
    stream_b.global_now = stream.global_now;
  endtask

  task automatic wait_ready();
    while (in_reset) @(posedge clk);
  endtask

  // Global registers and filters
  task automatic program_globals(kw_global g);
    reg_write(REG_FRAME_HDR, 0, 32'(g.hdr_len));
    reg_write(REG_FRAME_LEN, 0, g.frame_len_word());
    reg_write(REG_TYPE_OFFSET, 0, 32'(g.type_offset));
    for (int k = 0; k < Filters; k++) begin
      reg_write(REG_FILTER_CFG, k, g.filter_cfg_word(k));
      reg_write(REG_FILTER_GROUP, k, g.filter_group[k]);
    end
    wait_cycles(3);
    stream.global_now = g;
    stream_b.global_now = stream.global_now;
  endtask

  // Live tables, logged for the model
  task automatic cam_commit(int unsigned index, bit [63:0] key, bit valid, bit clear);
    kw_axil_req req;
    kw_live_write wr = new();
    reg_write(REG_CAM_KEY_LO, index, key[31:0]);
    reg_write(REG_CAM_KEY_HI, index, key[63:32]);
    axil_write(reg_addr(REG_CAM_CTRL, index), {29'd0, clear, valid, 1'b1}, req);
    if (req.resp != 2'b00) fail("INST_CAM commit refused");
    wr.is_cam = 1;
    wr.index = index;
    wr.key = key;
    wr.valid = valid;
    wr.clear = clear;
    wr.w_edge = req.w_edge;
    wr.b_edge = req.b_edge;
    model.writes.push_back(wr);
  endtask

  task automatic act_write(int unsigned index, int buy, int sell);
    kw_axil_req req;
    kw_live_write wr = new();
    reg_write(REG_ACT_BUY, index, 32'(buy));
    axil_write(reg_addr(REG_ACT_SELL, index), 32'(sell), req);
    if (req.resp != 2'b00) fail("INST_ACT write refused");
    wr.is_cam = 0;
    wr.index = index;
    wr.buy = buy;
    wr.sell = sell;
    wr.w_edge = req.w_edge;
    wr.b_edge = req.b_edge;
    model.writes.push_back(wr);
  endtask

  task automatic program_tables();
    kw_act_table thresholds = new(model_rng);
    thresholds.draw();
    foreach (feed.inst_key[i]) cam_commit(i, feed.inst_key[i], 1'b1, 1'b1);
    for (int i = 0; i < Instruments; i++) act_write(i, thresholds.buy[i], thresholds.sell[i]);
  endtask

  // Context image load and swap
  task automatic load_shadow(kw_image img);
    int unsigned copy = 1 - active_copy;
    int unsigned writes = 0;
    kw_axil_req last;
    kw_axil_req pending[$];
    for (int w = 0; w < ImageWords; w++) begin
      if (kw_image::mask(w) == 0) continue;
      if (copy_known[copy] && copy_img[copy].word[w] == img.word[w]) continue;
      last = new();
      last.write = 1;
      last.addr = reg_addr(REG_SHADOW, w);
      last.data = img.word[w];
      last.strb = 4'hF;
      pending.push_back(last);
      axil.wq.push_back(last);
      writes++;
      while (axil.wq.size() > 4) @(posedge clk);
    end
    foreach (pending[i]) begin
      while (!pending[i].done) @(posedge clk);
      if (pending[i].resp != 2'b00) fail($sformatf("shadow write of 0x%05h got response %0d", pending[i].addr,
                                                   pending[i].resp));
    end
    copy_img[copy] = img;
    copy_known[copy] = 1;
    img.frozen = 1;
    if ($test$plusargs("DUMP_IMAGE")) begin
      int fd = $fopen({img.name, ".hex"}, "w");
      for (int w = 0; w < ImageWords; w++) $fdisplay(fd, "%08h", img.word[w]);
      $fclose(fd);
    end
    $display("[tb] loaded %s into copy %0d with %0d writes", img.name, copy, writes);
  endtask

  task automatic wait_state_not(int unsigned state, output bit [31:0] status);
    int unsigned polls = 0;
    do begin
      reg_read(REG_CTX_STATUS, 0, status);
      polls++;
      if (polls > 20000) fail($sformatf("CTX_STATUS stuck in state %0d", state));
    end while (status[1:0] == state);
  endtask

  // Arm the shadow copy; expect_code 0 means the swap must succeed
  task automatic arm(bit [31:0] crc, int unsigned expect_code, output kw_axil_req arm_req);
    reg_write(REG_CTX_CRC_EXPECT, 0, crc);
    axil_write(reg_addr(REG_CTX_ARM), 32'h1, arm_req);
    if (arm_req.resp != 2'b00) fail("CTX_ARM refused in state IDLE");
    follow_arm(expect_code);
  endtask

  // Follow an ARM accepted in IDLE through the scan and the drain. The shadow must hold
  // copy_img of the shadow copy.
  task automatic follow_arm(int unsigned expect_code);
    bit [31:0] status;
    bit [31:0] seen;
    bit [31:0] swap_seq;
    int unsigned shadow = 1 - active_copy;
    kw_swap_point sp;
    wait_state_not(CTX_SCANNING, status);
    reg_read(REG_CTX_CRC_SEEN, 0, seen);
    cover_arm(status[5] ? int'(status[11:8]) : 0);
    if (seen != copy_img[shadow].crc()) fail($sformatf("CTX_CRC_SEEN 0x%08h, image CRC 0x%08h", seen, copy_img[shadow].crc()));
    if (expect_code != 0) begin
      arm_failures++;
      if (status[1:0] != CTX_IDLE || !status[5] || status[11:8] != expect_code || status[2] != active_copy[0] ||
          status[3] != model_valid)
        fail($sformatf("ARM failure %0d: CTX_STATUS 0x%08h", expect_code, status));
      return;
    end
    if (status[5]) fail($sformatf("ARM failed with code %0d", status[11:8]));
    reg_read(REG_CTX_SWAP_SEQ, 0, swap_seq);
    sp = new();
    sp.seq = swap_seq[28:0];
    sp.ctx = shadow;
    sp.image = copy_img[shadow];
    model.swaps.push_back(sp);
    active_copy = shadow;
    model_valid = 1;
    swap_count++;
    if (status[2] != active_copy[0] || !status[3]) fail($sformatf("after the flip CTX_STATUS is 0x%08h", status));
    while (status[1:0] != CTX_IDLE) wait_state_not(CTX_DRAINING, status);
    if (!status[4] || status[5] || status[2] != active_copy[0] || !status[3])
      fail($sformatf("after the swap CTX_STATUS is 0x%08h", status));
  endtask

  task automatic swap_to(kw_image img);
    kw_axil_req req;
    if (copy_img[1-active_copy] != img) load_shadow(img);
    arm(img.crc(), 0, req);
  endtask

  function automatic kw_image new_ensemble(string name);
    kw_image img = new(name);
    kw_ensemble ensemble = new(feed, model_rng);
    ensemble.draw(img);
    return img;
  endfunction

  // Draw the idle gap before a frame and the beats of its live writes
  function automatic void shape_frame(kw_frame_data data);
    int unsigned after = 0;
    data.gap = shape.gap(data.least_gap);
    foreach (data.actions[i]) begin
      kw_live_write timing = new();
      timing.time_in(data.actions[i].beat_first, data.actions[i].beat_last, after, traffic_rng);
      data.actions[i].beat = timing.beat;
      after = timing.beat + 1;
    end
  endfunction

  function automatic kw_frame make_frame(kw_frame_data data);
    kw_frame fr = new(data);
    shape_frame(data);
    return fr;
  endfunction

  // Feed the frames of the list to the driver
  task automatic feed_frames();
    do begin
      foreach (items[i]) begin
        if (items[i].framing != null) begin
          while (!stream.idle()) @(posedge clk);
          wait_cycles(4);
          program_globals(items[i].framing);
        end else begin
          kw_frame fr;
          while (stream.queue.size() > queue_limit) @(posedge clk);
          if (placed_start >= 0) place_frame(items[i].frame);
          fr = make_frame(items[i].frame);
          stream.queue.push_back(fr);
        end
      end
    end while (loop_frames && !traffic_done);
    while (!stream.idle()) @(posedge clk);
  endtask

  // Carry out the live writes that frames ask for
  task automatic run_actions();
    while (!traffic_done || stream.fired.size() > 0) begin
      if (stream.fired.size() == 0) begin
        @(posedge clk);
        continue;
      end
      begin
        kw_action act = stream.fired.pop_front();
        action_running = 1;
        if (act.kind == "cam") cam_commit(act.index, act.key, act.valid, act.clear);
        else act_write(act.index, act.buy, act.sell);
        action_running = 0;
      end
    end
  endtask

  // Swap between two models under traffic, with a fresh model now and then
  task automatic run_swaps(kw_image first, kw_image second);
    kw_image img_b = second;
    kw_swap_point plan = new();
    for (int n = 0; n < swaps_wanted; n++) begin
      plan.time_in(traffic_rng);
      wait_cycles(plan.delay);
      if (fresh_every != 0 && n > 0 && n % fresh_every == 0) begin
        kw_image fresh = new_ensemble($sformatf("fresh%0d", n));
        swap_to(fresh);
      end else begin
        kw_axil_req req;
        if (n == 0) swap_to(img_b);
        else arm(copy_img[1-active_copy].crc(), 0, req);
      end
      if ((n + 1) % 50 == 0) $display("[tb] %0d swaps done", n + 1);
    end
    traffic_done = 1;
  endtask

  // Wait for every record and log copy to leave
  task automatic drain();
    int unsigned quiet = 0;
    while (!stream.idle() || !stream_b.idle()) @(posedge clk);
    wait_cycles(64);
    log_hold = 0;
    log_ready_pct = 100;
    while (quiet < 32) begin
      @(posedge clk);
      quiet = (m_log_tvalid === 1'b1) ? 0 : quiet + 1;
    end
  endtask

  // Compare records, log and counters with the model
  task automatic check_all(string label);
    bit [31:0] lo;
    bit [31:0] hi;
    bit [31:0] irq_status;
    longint unsigned expect_count[Counters];
    $display("[tb] %s: model over %0d frames", label, stream.sent.size() + stream_b.sent.size());
    if (two_lines) begin
      ab_model();
      check_ab_requirements();
      if (feed.option("check_state") != 0) check_state(label);
    end else model.run(stream.sent);
    foreach (model.errors[i]) $display("[model] %s", model.errors[i]);
    if (model.errors.size() > 0) fail({"model: ", model.errors[0]});
    board.compare(model.expected, monitor.dec);
    board.compare_log(monitor.dec, monitor.log, Cfg.log_depth);
    cover_log(board.log_dropped);
    foreach (monitor.dec[i]) cover_record(monitor.dec[i].rec);
    expect_count = model.count;
    expect_count[CNT_SWAPS] = swap_count;
    expect_count[CNT_LOG_DROPS] = board.log_dropped;
    for (int n = 0; n < Counters; n++) begin
      reg_read(REG_COUNTER_LO, n, lo);
      reg_read(REG_COUNTER_HI, n, hi);
      if ({hi, lo} != expect_count[n])
        board.error($sformatf("counter %s is %0d, expected %0d", counter_names[n], {hi, lo}, expect_count[n]));
    end
    reg_read(REG_IRQ_STATUS, 0, irq_status);
    if (irq_status[IrqSwapped] != (swap_count > 0) || irq_status[IrqArmFailed] != (arm_failures > 0) ||
        irq_status[IrqRetract] != (model.count[CNT_RETRACTS] > 0) || irq_status[IrqLogDrop] != (board.log_dropped > 0) ||
        irq_status[IrqLineDownB:IrqLineDownA] != down_seen)
      board.error($sformatf("IRQ_STATUS is 0x%08h", irq_status));
    if (two_lines) check_line_status();
    if (feed.option("equal_scores") != 0) begin
      bit [21:0] first;
      bit have = 0;
      foreach (monitor.dec[i]) begin
        if (monitor.dec[i].rec[1:0] != KIND_DECISION) continue;
        if (!have) first = monitor.dec[i].rec[34:13];
        else if (monitor.dec[i].rec[34:13] != first)
          board.error($sformatf("seq %0d scored %0d, seq 0 group scored %0d", monitor.dec[i].rec[63:35],
                                $signed(monitor.dec[i].rec[34:13]), $signed(first)));
        have = 1;
      end
      if (!have) board.error("no decision to compare scores");
    end
    print_figures(label);
    if (two_lines) print_line_figures(label);
    if (board.errors.size() > 0) fail(board.errors[0]);
  endtask

  // Counts that the records, drops and swaps of a checked run come to, one subject per line
  task automatic print_figures(string label);
    longint unsigned decisions = model.count[CNT_DEC_PASS] + model.count[CNT_DEC_BUY] + model.count[CNT_DEC_SELL];
    longint unsigned drops = model.count[CNT_DROP_NO_MODEL] + model.count[CNT_DROP_UNKNOWN] +
        model.count[CNT_DROP_NO_KEY] + model.count[CNT_DROP_CAM_MISS] + model.count[CNT_DROP_FCS];
    longint lost = longint'(model.count[CNT_MSG_ACCEPTED]) - longint'(decisions + model.count[CNT_FLAGGED_PASS] + drops);
    int unsigned by_context[2] = '{0, 0};
    kw_image fresh[$];

    // Records of each context, and swaps to a model that no earlier swap used
    foreach (monitor.dec[i]) if (monitor.dec[i].rec[1:0] != KIND_RETRACT) by_context[monitor.dec[i].rec[2]]++;
    foreach (model.swaps[i]) begin
      bit known = 0;
      foreach (fresh[j]) if (fresh[j] == model.swaps[i].image) known = 1;
      if (!known) fresh.push_back(model.swaps[i].image);
    end
    if (lost != 0) board.error($sformatf("%0d accepted messages have neither a record nor a counted drop", lost));
    if (board.retracts_at_e4 != model.count[CNT_RETRACTS])
      board.error($sformatf("%0d of %0d retracts confirmed at E + 4", board.retracts_at_e4, model.count[CNT_RETRACTS]));

    $display("[tb] %s: sent %0d frames, %0d beats, %0d messages accepted, %0d rejected", label, stream.sent.size(),
             stream.beats_total, model.count[CNT_MSG_ACCEPTED], model.count[CNT_MSG_REJECTED]);
    $display("[tb] %s: %0d messages, %0d records checked, %0d log copies dropped", label, model.messages,
             board.checked, board.log_dropped);
    $display("[tb] %s: records: %0d decisions (%0d pass, %0d buy, %0d sell), %0d flagged passes, %0d retracts, %0d of them checked at E + 4",
             label, decisions, model.count[CNT_DEC_PASS], model.count[CNT_DEC_BUY], model.count[CNT_DEC_SELL],
             model.count[CNT_FLAGGED_PASS], model.count[CNT_RETRACTS], board.retracts_at_e4);
    $display("[tb] %s: without a record: %0d no model, %0d unknown type, %0d no key, %0d CAM miss, %0d FCS suppression, %0d in all, %0d lost",
             label, model.count[CNT_DROP_NO_MODEL], model.count[CNT_DROP_UNKNOWN], model.count[CNT_DROP_NO_KEY],
             model.count[CNT_DROP_CAM_MISS], model.count[CNT_DROP_FCS], drops, lost);
    $display("[tb] %s: records by context: %0d in context 0, %0d in context 1", label, by_context[0], by_context[1]);
    $display("[tb] %s: swaps: %0d armed, %0d swapped, %0d to a fresh model, %0d rollbacks, %0d refused", label,
             axil.arms_taken, swap_count, fresh.size(), model.swaps.size() - fresh.size(), arm_failures);
    if (board.lat_max >= 0)
      $display("[tb] %s: latency L = %0d cycles, spread %0d over %0d records", label, board.lat_min,
               board.lat_max - board.lat_min, board.lat_count);
    else $display("[tb] %s: latency L not measured, no record", label);
  endtask

  // Standard setup: globals, tables and one model
  task automatic setup(bit with_model, output kw_image img_a);
    program_globals(feed.global_cfg);
    program_tables();
    img_a = new_ensemble("model_a");
    if (with_model) swap_to(img_a);
  endtask

  // Traffic test with optional swaps
  task automatic test_traffic();
    kw_image img_a;
    kw_image img_b;
    setup(1, img_a);
    if (swaps_wanted > 0) img_b = new_ensemble("model_b");
    traffic_done = 0;
    fork
      begin
        feed_frames();
        if (swaps_wanted == 0) traffic_done = 1;
      end
      run_actions();
      if (swaps_wanted > 0) run_swaps(img_a, img_b);
    join
    drain();
    check_all("traffic");
  endtask

  // Second-line registers at their reset values
  task automatic check_line_reset(string when);
    expect_reg(REG_LINE_CTRL, 0, 32'h1, {"LINE_CTRL ", when});
    expect_reg(REG_SEQUENCE_FIELD, 0, 0, {"SEQUENCE_FIELD ", when});
    expect_reg(REG_IDLE_LIMIT, 0, 0, {"IDLE_LIMIT ", when});
    expect_reg(REG_RESYNC, 0, 0, {"RESYNC ", when});
    expect_reg(REG_LINE_STATUS, 0, 0, {"LINE_STATUS ", when});
    expect_reg(REG_LONGEST_WAIT, 0, 0, {"LONGEST_WAIT ", when});
    for (int k = 0; k < Filters; k++) expect_reg(REG_NEWEST, k, 0, {"NEWEST ", when});
  endtask

  localparam bit [17:0] holes[15] = '{
      18'h0000C,
      18'h0002C,
      18'h00048,
      18'h0007C,
      18'h000C0,
      18'h00180,
      18'h00214,
      18'h00588,
      18'h0100C,
      18'h02000,
      18'h03800,
      18'h1FFFC,
      18'h26000,
      18'h3FFFC,
      18'h00300
  };

  // Registers of the map
  task automatic test_registers();
    bit [31:0] data;
    kw_axil_req wreq;
    kw_axil_req rreq;
    kw_image img;

    // Reset values and read-only words
    expect_reg(REG_ID, 0, kw_reg_addr(REG_ID_VALUE, 0), "ID");
    expect_reg(REG_BUILD0, 0, {8'(Cfg.latency), 8'(Cfg.features), 4'd0, 4'(Cfg.depth), 8'(Cfg.trees)},
               "BUILD0");
    expect_reg(REG_BUILD1, 0, {16'(Cfg.instruments), 16'(Cfg.comparators)}, "BUILD1");
    expect_reg(REG_IRQ_STATUS, 0, 0, "IRQ_STATUS reset");
    expect_reg(REG_IRQ_ENABLE, 0, 0, "IRQ_ENABLE reset");
    expect_reg(REG_FRAME_HDR, 0, 0, "FRAME_HDR reset");
    expect_reg(REG_FRAME_LEN, 0, 32'h300, "FRAME_LEN reset");
    expect_reg(REG_TYPE_OFFSET, 0, 2, "TYPE_OFFSET reset");
    check_line_reset("reset");
    if (kw_reg_addr(REG_COUNTER_COUNT, 0) != Counters)
      fail($sformatf("the register header has %0d counters, the testbench %0d", kw_reg_addr(REG_COUNTER_COUNT, 0),
                     Counters));
    for (int k = 0; k < Filters; k++) begin
      expect_reg(REG_FILTER_CFG, k, 0, "FILTER.CFG reset");
      expect_reg(REG_FILTER_GROUP, k, 0, "FILTER.GROUP reset");
    end
    expect_reg(REG_CTX_STATUS, 0, 0, "CTX_STATUS reset");
    expect_reg(REG_CTX_CRC_EXPECT, 0, 0, "CTX_CRC_EXPECT reset");
    expect_reg(REG_CTX_ARM, 0, 0, "CTX_ARM read");
    expect_reg(REG_CTX_SWAP_SEQ, 0, 0, "CTX_SWAP_SEQ reset");
    expect_reg(REG_CTX_CRC_SEEN, 0, 0, "CTX_CRC_SEEN reset");
    for (int n = 0; n < Counters; n++) begin
      expect_reg(REG_COUNTER_LO, n, 0, "counter LO reset");
      expect_reg(REG_COUNTER_HI, n, 0, "counter HI reset");
    end
    for (int i = 0; i < Instruments; i += 17) expect_reg(REG_CAM_CTRL, i, 0, "INST_CAM.CTRL reset");
    $display("[tb] reset values checked");

    // Read and write of every RW register, unimplemented bits read as zero
    reg_write(REG_IRQ_ENABLE, 0, 32'hFFFF_FFFF);
    expect_reg(REG_IRQ_ENABLE, 0, 32'h3F, "IRQ_ENABLE");
    reg_write(REG_IRQ_ENABLE, 0, 0);
    reg_write(REG_SEQUENCE_FIELD, 0, 32'hFFFF_FFFF);
    expect_reg(REG_SEQUENCE_FIELD, 0, 32'h3FF, "SEQUENCE_FIELD");
    reg_write(REG_SEQUENCE_FIELD, 0, 32'h0000_0105);
    expect_reg(REG_SEQUENCE_FIELD, 0, 32'h0000_0105, "SEQUENCE_FIELD");
    reg_write(REG_SEQUENCE_FIELD, 0, 0);
    reg_write(REG_IDLE_LIMIT, 0, 32'hFFFF_FFFF);
    expect_reg(REG_IDLE_LIMIT, 0, 32'hFFFF_FFFF, "IDLE_LIMIT");
    reg_write(REG_IDLE_LIMIT, 0, 0);
    expect_reg(REG_IDLE_LIMIT, 0, 0, "IDLE_LIMIT");
    reg_write(REG_LINE_CTRL, 0, 32'hFFFF_FFFC);
    expect_reg(REG_LINE_CTRL, 0, 32'h0, "LINE_CTRL");
    reg_write(REG_LINE_CTRL, 0, 32'hFFFF_FFFF);
    expect_reg(REG_LINE_CTRL, 0, 32'h3, "LINE_CTRL");
    reg_write(REG_LINE_CTRL, 0, 32'h1);
    expect_reg(REG_LINE_CTRL, 0, 32'h1, "LINE_CTRL");
    reg_write(REG_RESYNC, 0, 32'hFFFF_FFFF);
    expect_reg(REG_RESYNC, 0, 0, "RESYNC read");
    reg_write(REG_LONGEST_WAIT, 0, 32'h1234_5678);
    expect_reg(REG_LONGEST_WAIT, 0, 0, "LONGEST_WAIT after a write");
    expect_reg(REG_LINE_STATUS, 0, 0, "LINE_STATUS with line B disabled");
    reg_write(REG_FRAME_HDR, 0, 32'hFFFF_FF5A);
    expect_reg(REG_FRAME_HDR, 0, 32'h5A, "FRAME_HDR");
    reg_write(REG_FRAME_LEN, 0, 32'hFFFF_FFFF);
    expect_reg(REG_FRAME_LEN, 0, 32'hFFFF_030F, "FRAME_LEN");
    reg_write(REG_TYPE_OFFSET, 0, 32'hFFFF_FFF7);
    expect_reg(REG_TYPE_OFFSET, 0, 32'h7, "TYPE_OFFSET");
    for (int k = 0; k < Filters; k++) begin
      bit [31:0] cfg_word = 32'(rng.next());
      bit [31:0] group = 32'(rng.next());
      reg_write(REG_FILTER_CFG, k, cfg_word);
      reg_write(REG_FILTER_GROUP, k, group);
      expect_reg(REG_FILTER_CFG, k, cfg_word & 32'h8003_FFFF, "FILTER.CFG");
      expect_reg(REG_FILTER_GROUP, k, group, "FILTER.GROUP");
    end
    reg_write(REG_CTX_CRC_EXPECT, 0, 32'hDEAD_BEEF);
    expect_reg(REG_CTX_CRC_EXPECT, 0, 32'hDEAD_BEEF, "CTX_CRC_EXPECT");
    for (int n = 0; n < 24; n++) begin
      int unsigned i = rng.below(Instruments);
      bit [63:0] key = rng.next();
      int buy = rng.range(-(1 << 21), (1 << 21) - 1);
      int sell = rng.range(-(1 << 21), (1 << 21) - 1);
      cam_commit(i, key, 1'b1, 1'b0);
      expect_reg(REG_CAM_KEY_LO, i, key[31:0], "INST_CAM.KEY_LO");
      expect_reg(REG_CAM_KEY_HI, i, key[63:32], "INST_CAM.KEY_HI");
      expect_reg(REG_CAM_CTRL, i, 32'h2, "INST_CAM.CTRL");
      reg_write(REG_CAM_KEY_LO, (i + 1) % Instruments, ~key[31:0]);
      expect_reg(REG_CAM_KEY_LO, i, key[31:0], "INST_CAM.KEY_LO after a staging write");
      cam_commit(i, key, 1'b0, 1'b1);
      expect_reg(REG_CAM_CTRL, i, 32'h0, "INST_CAM.CTRL invalid");
      act_write(i, buy, sell);
      expect_reg(REG_ACT_BUY, i, 32'(buy), "INST_ACT.BUY");
      expect_reg(REG_ACT_SELL, i, 32'(sell), "INST_ACT.SELL");
    end

    // Write CTRL without COMMIT, which must leave the entry as it was
    cam_commit(0, 64'h0123_4567_89AB_CDEF, 1'b1, 1'b0);
    reg_write(REG_CAM_KEY_LO, 0, 32'h5555_5555);
    reg_write(REG_CAM_CTRL, 0, 32'h4);
    expect_reg(REG_CAM_CTRL, 0, 32'h2, "INST_CAM.CTRL after a write without COMMIT");
    expect_reg(REG_CAM_KEY_LO, 0, 32'h89AB_CDEF, "INST_CAM.KEY_LO after a write without COMMIT");
    cam_commit(0, 64'h0123_4567_89AB_CDEF, 1'b0, 1'b1);
    reg_write(REG_CAM_CTRL, 0, 32'h6);
    expect_reg(REG_CAM_CTRL, 0, 32'h0, "INST_CAM.CTRL after VALID without COMMIT");
    for (int n = 0; n < 64; n++) begin
      int unsigned w = rng.below(ImageWords);
      bit [31:0] value = 32'(rng.next());
      reg_write(REG_SHADOW, w, value);
      expect_reg(REG_SHADOW, w, value & kw_image::mask(w), "SHADOW");
    end
    copy_known[1] = 0;
    $display("[tb] read and write checked");

    // Read-only words, bad strobes and holes get SLVERR and change nothing
    expect_slverr_write(reg_addr(REG_ID), 32'h0, "ID");
    expect_slverr_write(reg_addr(REG_BUILD0), 32'h0, "BUILD0");
    expect_slverr_write(reg_addr(REG_CTX_STATUS), 32'h3, "CTX_STATUS");
    expect_slverr_write(reg_addr(REG_CTX_SWAP_SEQ), 32'h3, "CTX_SWAP_SEQ");
    expect_slverr_write(reg_addr(REG_CTX_CRC_SEEN), 32'h3, "CTX_CRC_SEEN");
    expect_slverr_write(reg_addr(REG_COUNTER_LO, 5), 32'h3, "COUNTER.LO");
    expect_slverr_write(reg_addr(REG_COUNTER_HI, 5), 32'h3, "COUNTER.HI");
    expect_slverr_write(reg_addr(REG_COUNTER_LO, Counters - 1), 32'h3, "last COUNTER.LO");
    expect_slverr_write(reg_addr(REG_LINE_STATUS), 32'h3, "LINE_STATUS");
    expect_slverr_write(reg_addr(REG_NEWEST, 0), 32'h3, "NEWEST[0]");
    expect_slverr_write(reg_addr(REG_NEWEST, Filters - 1), 32'h3, "NEWEST[15]");
    expect_slverr_write(reg_addr(REG_LINE_CTRL), 32'h3, "LINE_CTRL strobe", 4'h1);
    expect_reg(REG_LINE_CTRL, 0, 32'h1, "LINE_CTRL after a bad strobe");
    expect_slverr_write(reg_addr(REG_FRAME_HDR), 32'h11, "FRAME_HDR strobe", 4'h1);
    expect_slverr_write(reg_addr(REG_IRQ_ENABLE), 32'hF, "IRQ_ENABLE strobe", 4'h7);
    expect_reg(REG_FRAME_HDR, 0, 32'h5A, "FRAME_HDR after a bad strobe");
    expect_reg(REG_IRQ_ENABLE, 0, 32'h0, "IRQ_ENABLE after a bad strobe");
    expect_reg(REG_ID, 0, kw_reg_addr(REG_ID_VALUE, 0), "ID after a write");
    foreach (holes[i]) begin
      expect_slverr_write(holes[i], 32'hFFFF_FFFF, $sformatf("hole 0x%05h", holes[i]));
      expect_slverr_read(holes[i], $sformatf("hole 0x%05h", holes[i]));
    end
    reg_write(REG_CTX_ARM, 0, 32'h0);
    expect_reg(REG_CTX_STATUS, 0, 0, "CTX_STATUS after ARM with bit 0 clear");
    $display("[tb] SLVERR cases checked");

    // Write and read in the same cycle: the read sees the write
    fork
      axil_write(reg_addr(REG_FRAME_HDR), 32'h33, wreq);
      axil_read(reg_addr(REG_FRAME_HDR), rreq);
    join
    if (rreq.a_edge >= wreq.w_edge && rreq.a_edge >= wreq.a_edge && rreq.rdata != 32'h33)
      fail($sformatf("read accepted with a write returned 0x%08h", rreq.rdata));

    // Interrupt: an ARM failure raises ARM_FAILED, RW1C clears it
    img = new_ensemble("registers");
    load_shadow(img);
    arm(~img.crc(), ARM_BAD_CRC, wreq);
    expect_reg(REG_IRQ_STATUS, 0, 32'h2, "IRQ_STATUS after a failed ARM");
    if (irq !== 1'b0) fail("irq high with IRQ_ENABLE clear");
    reg_write(REG_IRQ_ENABLE, 0, 32'h2);
    wait_cycles(2);
    if (irq !== 1'b1) fail("irq low with ARM_FAILED enabled");
    reg_write(REG_IRQ_STATUS, 0, 32'hD);
    expect_reg(REG_IRQ_STATUS, 0, 32'h2, "IRQ_STATUS after clearing other bits");
    reg_write(REG_IRQ_STATUS, 0, 32'h2);
    expect_reg(REG_IRQ_STATUS, 0, 32'h0, "IRQ_STATUS after clearing");
    wait_cycles(2);
    if (irq !== 1'b0) fail("irq high after clearing");
    reg_write(REG_IRQ_ENABLE, 0, 32'h0);
    arm_failures = 0;
    $display("[tb] interrupt checked");

    // Counters with traffic, LO then HI
    test_traffic();
  endtask

  // Context swap, ARM checks and SLVERR while pending
  task automatic test_swap();
    kw_image img_a;
    kw_image img_b;
    kw_image bad;
    kw_axil_req req;
    bit [31:0] status;
    bit [31:0] seq_now;
    setup(0, img_a);

    // Messages before any model are dropped
    for (int i = 0; i < 10 && i < items.size(); i++)
      if (items[i].frame != null) begin
        kw_frame fr = new(items[i].frame);
        stream.queue.push_back(fr);
      end
    while (!stream.idle()) @(posedge clk);
    wait_cycles(40);

    // Each ARM check failing
    load_shadow(img_a);
    arm(~img_a.crc(), ARM_BAD_CRC, req);
    bad = img_a.clone("bad_pool_order");
    for (int p = 1; p < PoolSize; p++)
      if (bad.word[ImagePoolBase+p][31] && bad.word[ImagePoolBase+p-1][31] &&
          bad.word[ImagePoolBase+p][28:24] == bad.word[ImagePoolBase+p-1][28:24]) begin
        bit [31:0] v = bad.word[ImagePoolBase+p-1];
        v[15:0] = 16'h7FFF;
        bad.set(ImagePoolBase + p - 1, v);
        v = bad.word[ImagePoolBase+p];
        v[15:0] = 16'h8000;
        bad.set(ImagePoolBase + p, v);
        break;
      end
    load_shadow(bad);
    arm(bad.crc(), ARM_BAD_POOL, req);
    bad = img_a.clone("bad_pool_rank");
    for (int p = 0; p < PoolSize; p++)
      if (bad.word[ImagePoolBase+p][31]) begin
        bit [31:0] v = bad.word[ImagePoolBase+p];
        v[20:16] = v[20:16] + 1;
        bad.set(ImagePoolBase + p, v);
        break;
      end
    load_shadow(bad);
    arm(bad.crc(), ARM_BAD_POOL, req);
    bad = img_a.clone("bad_pool_rank_limit");
    for (int p = 0; p < PoolSize; p++)
      if (bad.word[ImagePoolBase+p][31]) begin
        bit [31:0] v = bad.word[ImagePoolBase+p];
        v[20:16] = 5'd31;
        bad.set(ImagePoolBase + p, v);
        break;
      end
    load_shadow(bad);
    arm(bad.crc(), ARM_BAD_POOL, req);
    for (int variant = 0; variant < 4; variant++) begin
      int t = 0;
      while (!feed.layouts[t].used) t++;
      bad = img_a.clone($sformatf("bad_type%0d", variant));
      case (variant)
        0: bad.set(ImageTypeStride * t, {1'b1, 15'd0, 4'(feed.layouts[t].key), 4'(feed.layouts[t].trigger),
                                         8'(feed.layouts[t].code)});
        1: bad.set(ImageTypeStride * t + ImageTypeDescBase + feed.layouts[t].key, 32'h0);
        2: bad.set(ImageTypeStride * t + ImageTypeDescBase + feed.layouts[t].trigger, 32'h8000_0003);
        default: begin
          // Enable a spare one-byte descriptor at offset 0, before the type byte
          int d = 0;
          if (feed.global_cfg.type_offset == 0) fail("the swap test needs a type byte offset above 0");
          while (feed.layouts[t].desc_en[d]) d++;
          bad.set(ImageTypeStride * t + ImageTypeDescBase + d, 32'h8000_0000);
        end
      endcase
      load_shadow(bad);
      arm(bad.crc(), ARM_BAD_TYPE, req);
    end
    $display("[tb] ARM checks fail as expected");

    // Arm on an idle line, with SLVERR checks while scanning
    load_shadow(img_a);
    reg_write(REG_CTX_CRC_EXPECT, 0, img_a.crc());
    axil_write(reg_addr(REG_CTX_ARM), 32'h1, req);
    if (req.resp != 2'b00) fail("CTX_ARM refused");
    expect_slverr_write(reg_addr(REG_CTX_ARM), 32'h1, "second ARM");
    expect_slverr_write(reg_addr(REG_CTX_CRC_EXPECT), 32'h0, "CTX_CRC_EXPECT while scanning");
    expect_slverr_write(reg_addr(REG_SHADOW, 5), 32'h0, "shadow write while scanning");
    expect_slverr_read(reg_addr(REG_SHADOW, 5), "shadow read while scanning");
    expect_reg(REG_CTX_CRC_EXPECT, 0, img_a.crc(), "CTX_CRC_EXPECT after a refused write");
    wait_state_not(CTX_SCANNING, status);
    if (status[5]) fail($sformatf("ARM failed with code %0d", status[11:8]));
    reg_read(REG_CTX_SWAP_SEQ, 0, seq_now);
    begin
      kw_swap_point sp = new();
      sp.seq = seq_now;
      sp.ctx = 1 - active_copy;
      sp.image = img_a;
      model.swaps.push_back(sp);
      active_copy = 1 - active_copy;
      model_valid = 1;
      swap_count++;
    end
    while (status[1:0] != CTX_IDLE) wait_state_not(CTX_DRAINING, status);
    if (!status[4] || !status[3] || status[2] != active_copy[0]) fail($sformatf("CTX_STATUS 0x%08h after swap", status));

    // Swaps with traffic, rollback and a fresh model
    img_b = new_ensemble("model_b");
    swaps_wanted = 6;
    fresh_every = 4;
    traffic_done = 0;
    fork
      begin
        feed_frames();
      end
      run_actions();
      run_swaps(img_a, img_b);
    join
    drain();
    check_all("swap");
  endtask

  // Measure the delay from the ARM write to the flip with one-beat messages. A message whose 16th
  // byte is transferred at edge w + delta or later takes the new context, where w is the edge of the
  // ARM write's data.
  task automatic calibrate_flip(kw_item calib[$], output longint delta);
    kw_axil_req req;
    bit [31:0] swap_seq;
    delta = -1;
    for (int attempt = 0; attempt < 12 && delta < 0; attempt++) begin
      longint arm_w;
      traffic_done = 0;
      fork
        begin
          while (!traffic_done) begin
            foreach (calib[i]) begin
              kw_frame fr = new(calib[i].frame);
              while (stream.queue.size() > 8) @(posedge clk);
              stream.queue.push_back(fr);
            end
          end
        end
        begin
          wait_cycles(20 + attempt * 3);
          arm(copy_img[1-active_copy].crc(), 0, req);
          arm_w = req.w_edge;
          traffic_done = 1;
        end
      join
      while (!stream.idle()) @(posedge clk);
      wait_cycles(40);
      model.run(stream.sent);
      stream.sent.delete();
      swap_seq = model.swaps[$].seq;
      foreach (model.accepted[i]) begin
        int unsigned s = model.accepted[i].rec[63:35];
        if (s == swap_seq && i > 0 && model.accepted[i-1].accept_edge + 1 == model.accepted[i].accept_edge)
          delta = model.accepted[i].accept_edge - arm_w;
      end
      model.accepted.delete();
      $display("[tb] calibration %0d: swap at seq %0d, delay %0d", attempt, swap_seq, delta);
    end
    if (delta < 0) fail("no calibration swap landed between two adjacent beats");
  endtask

  // A message that starts before the flip and is accepted after it uses the new context
  task automatic test_accept_boundary();
    kw_image img_a;
    kw_image img_b;
    kw_item calib[$];
    kw_item straddle[$];
    kw_global straddle_cfg;
    kw_axil_req req;
    bit [31:0] status;
    bit [31:0] swap_seq;
    longint delta = -1;
    int unsigned stage = 0;
    setup(1, img_a);
    img_b = new_ensemble("model_b");
    load_shadow(img_b);
    foreach (items[i]) begin
      if (items[i].framing != null) stage++;
      if (stage == 1 && items[i].frame != null) calib.push_back(items[i]);
      if (stage == 2 && items[i].frame != null) straddle.push_back(items[i]);
      if (stage == 1 && items[i].framing != null) program_globals(items[i].framing);
      if (stage == 2 && items[i].framing != null) straddle_cfg = items[i].framing;
    end

    calibrate_flip(calib, delta);

    // Straddle: first bytes one beat before the flip, sixteenth byte at the flip
    while (!stream.idle()) @(posedge clk);
    wait_cycles(20);
    program_globals(straddle_cfg);
    for (int n = 0; n < 3; n++) begin
      kw_frame fr = new(straddle[n].frame);
      longint target;
      int unsigned first_msg_byte = 42 + straddle_cfg.hdr_len;
      int unsigned second_acc_beat = (first_msg_byte + 48 + 15) / BeatBytes;
      int unsigned expected_seq;
      load_shadow(copy_img[1-active_copy]);
      reg_write(REG_CTX_CRC_EXPECT, 0, copy_img[1-active_copy].crc());
      axil_write(reg_addr(REG_CTX_ARM), 32'h1, req);
      target = req.w_edge + delta;
      fr.earliest = target - second_acc_beat;
      fr.data.gap = 0;
      stream.queue.push_back(fr);
      expected_seq = model.seq + 1;
      wait_state_not(CTX_SCANNING, status);
      reg_read(REG_CTX_SWAP_SEQ, 0, swap_seq);
      begin
        kw_swap_point sp = new();
        sp.seq = swap_seq;
        sp.ctx = 1 - active_copy;
        sp.image = copy_img[1-active_copy];
        model.swaps.push_back(sp);
        active_copy = 1 - active_copy;
        swap_count++;
      end
      while (status[1:0] != CTX_IDLE) wait_state_not(CTX_DRAINING, status);
      while (!stream.idle()) @(posedge clk);
      wait_cycles(40);
      model.run(stream.sent);
      foreach (model.accepted[i])
        if (model.accepted[i].rec[63:35] == expected_seq)
          $display("[tb] straddle %0d: message %0d first beat at %0d, sixteenth byte at %0d, flip due at %0d", n,
                   expected_seq, model.accepted[i].first_edge, model.accepted[i].accept_edge, target);
      stream.sent.delete();
      model.accepted.delete();
      if (swap_seq != expected_seq)
        fail($sformatf("CTX_SWAP_SEQ %0d, expected %0d for the message accepted at the flip", swap_seq, expected_seq));
    end
    // Final check over everything sent
    drain();
    board.compare(model.expected, monitor.dec);
    if (board.errors.size() > 0) fail(board.errors[0]);
    $display("[tb] accept_boundary: %0d records checked", board.checked);
  endtask

  // Flips placed at every edge around a rejected datagram that sits between two accepted ones
  task automatic test_swap_rejected();
    kw_image img_a;
    kw_image img_b;
    kw_item calib[$];
    kw_item cases[$];
    kw_global case_cfg;
    longint delta = -1;
    int unsigned stage = 0;
    int unsigned flips = 0;
    setup(1, img_a);
    img_b = new_ensemble("model_b");
    load_shadow(img_b);
    foreach (items[i]) begin
      if (items[i].framing != null) stage++;
      if (stage == 1 && items[i].frame != null) calib.push_back(items[i]);
      if (stage == 2 && items[i].frame != null) cases.push_back(items[i]);
      if (stage == 1 && items[i].framing != null) program_globals(items[i].framing);
      if (stage == 2 && items[i].framing != null) case_cfg = items[i].framing;
    end
    if (cases.size() == 0 || cases.size() % 3 != 0) fail("swap_rejected needs frames in groups of three");
    calibrate_flip(calib, delta);
    while (!stream.idle()) @(posedge clk);
    wait_cycles(20);
    program_globals(case_cfg);

    // Bit k of the feed option flip_edges<n> places a flip of case n at edge k - 2 of its rejected datagram
    for (int g = 0; g < cases.size(); g += 3) begin
      int unsigned rejected_beats = (cases[g+1].frame.bytes.size() + BeatBytes - 1) / BeatBytes;
      bit [31:0] edges = 32'(feed.option($sformatf("flip_edges%0d", g / 3)));
      if (edges == 0) fail($sformatf("stimulus: case %0d has no flip edges", g / 3));
      for (int offset = -2; offset < 30; offset++) begin
        kw_frame leading = new(cases[g].frame);
        kw_frame rejected = new(cases[g+1].frame);
        kw_frame trailing = new(cases[g+2].frame);
        kw_axil_req req;
        bit [31:0] status;
        bit [31:0] swap_seq;
        longint flip;
        longint unsigned filtered = model.count[CNT_RX_FILTERED];
        longint unsigned discarded = model.count[CNT_RX_DISCARDED];
        int unsigned before_messages = 0;
        int expected = -1;
        int landed = -1;
        string reason;
        string side;
        if (!edges[offset+2]) continue;

        // Arm the other copy, then start the rejected datagram offset edges before the flip
        reg_write(REG_CTX_CRC_EXPECT, 0, copy_img[1-active_copy].crc());
        axil_write(reg_addr(REG_CTX_ARM), 32'h1, req);
        if (req.resp != 2'b00) fail("CTX_ARM refused in state IDLE");
        flip = req.w_edge + delta;
        leading.earliest = flip - longint'(offset) - longint'(leading.beats());
        leading.data.gap = 0;
        rejected.data.gap = 0;
        trailing.data.gap = 0;
        stream.queue.push_back(leading);
        stream.queue.push_back(rejected);
        stream.queue.push_back(trailing);

        // Read the flip and the swap as arm() does
        wait_state_not(CTX_SCANNING, status);
        cover_arm(status[5] ? int'(status[11:8]) : 0);
        if (status[5]) fail($sformatf("ARM failed with code %0d", status[11:8]));
        reg_read(REG_CTX_SWAP_SEQ, 0, swap_seq);
        begin
          kw_swap_point sp = new();
          sp.seq = swap_seq[28:0];
          sp.ctx = 1 - active_copy;
          sp.image = copy_img[1-active_copy];
          model.swaps.push_back(sp);
        end
        active_copy = 1 - active_copy;
        swap_count++;
        if (status[2] != active_copy[0] || !status[3]) fail($sformatf("after the flip CTX_STATUS is 0x%08h", status));
        while (status[1:0] != CTX_IDLE) wait_state_not(CTX_DRAINING, status);
        if (!status[4] || status[5] || status[2] != active_copy[0] || !status[3])
          fail($sformatf("after the swap CTX_STATUS is 0x%08h", status));
        while (!stream.idle()) @(posedge clk);
        wait_cycles(40);
        if (rejected.beat_edge[0] != flip - longint'(offset))
          fail($sformatf("stimulus: rejected datagram started at edge %0d, %0d wanted", rejected.beat_edge[0],
                         flip - longint'(offset)));

        // The swap belongs to the first message accepted at or after the flip
        model.run(stream.sent);
        stream.sent.delete();
        foreach (model.accepted[i]) begin
          if (model.accepted[i].first_edge < rejected.beat_edge[0]) before_messages++;
          if (expected < 0 && model.accepted[i].accept_edge >= flip) begin
            expected = int'(model.accepted[i].rec[63:35]);
            landed = i;
          end
        end
        if (model.count[CNT_RX_FILTERED] > filtered) reason = "filtered";
        else if (model.count[CNT_RX_DISCARDED] > discarded) reason = "discarded";
        else fail("stimulus: the middle datagram of a case was accepted");
        if (landed < 0) fail($sformatf("stimulus: no message accepted after the flip at edge %0d", flip));
        if (offset >= 0 && offset < int'(rejected_beats) && landed != int'(before_messages))
          fail($sformatf("stimulus: flip inside the %s datagram lands on message %0d of the case", reason, landed));
        side = landed < int'(before_messages) ? "before" : "after";
        $display("[tb] %s datagram, flip at edge %0d of its %0d beats: CTX_SWAP_SEQ %0d, expected %0d (message %0d %s it)",
                 reason, offset, rejected_beats, swap_seq, expected,
                 landed < int'(before_messages) ? landed : landed - int'(before_messages), side);
        model.accepted.delete();
        if (swap_seq != 32'(expected))
          fail($sformatf("CTX_SWAP_SEQ %0d, expected %0d for a flip at edge %0d of a %s datagram", swap_seq,
                         expected, offset, reason));
        flips++;
      end
    end
    $display("[tb] swap_rejected: %0d flips around rejected datagrams", flips);
    traffic_done = 1;
    drain();
    check_all("swap_rejected");
  endtask

  // Reset in mid-traffic, then a frame and an access in the first cycle after it
  task automatic test_reset();
    kw_image img_a;
    kw_axil_req req;
    kw_model first_model;
    longint cut;
    int unsigned half = items.size() / 2;
    setup(1, img_a);
    traffic_done = 0;
    for (int i = 0; i < half; i++) if (items[i].frame != null) stream.queue.push_back(make_frame(items[i].frame));
    while (stream.frames_total < half / 2) @(posedge clk);
    while (!(stream.valid && stream.current != null && stream.beat > 0)) @(posedge clk);

    // Reset in the middle of a frame
    cut = edge_count;
    $display("[tb] reset at edge %0d in frame %0d beat %0d", cut, stream.frames_total, stream.beat);
    @(posedge clk);
    rst_n <= 1'b0;
    in_reset = 1;
    wait_cycles(3);
    stream.abandon();
    stream.queue.delete();
    axil.abandon();
    wait_cycles(64);
    first_model = model;
    first_model.run(stream.sent);
    board.compare(first_model.expected, monitor.dec, cut + 2);
    if (first_model.errors.size() > 0) fail({"model: ", first_model.errors[0]});
    if (board.errors.size() > 0) fail({"before reset: ", board.errors[0]});
    $display("[tb] %0d records before the reset checked", board.checked);
    // rst_n falls after edge cut + 1, so records at edges cut and cut + 1 may still leave
    foreach (monitor.dec[i]) if (monitor.dec[i].due > cut + 1 && monitor.dec[i].due < edge_count) fail("record during reset");

    // Fresh view after reset; INST_ACT and both image copies are kept
    model = new();
    model.act_buy = first_model.act_buy;
    model.act_sell = first_model.act_sell;
    model.act_known = first_model.act_known;
    monitor.dec.delete();
    monitor.log.delete();
    stream.sent.delete();
    stream.frames_total = 0;
    stream.global_now = new();
    stream_b.global_now = stream.global_now;
    board = new();
    model_valid = 0;
    active_copy = 0;
    swap_count = 0;
    for (int i = half; i < items.size() && stream.queue.size() < 1; i++)
      if (items[i].frame != null) stream.queue.push_back(make_frame(items[i].frame));
    stream.queue[0].data.gap = 0;
    rst_n <= 1'b1;
    @(posedge clk);
    begin
      kw_axil_req id_req = new();
      id_req.addr = reg_addr(REG_ID);
      axil.rq.push_back(id_req);
      while (in_reset) @(posedge clk);
      while (!id_req.done) @(posedge clk);
      if (id_req.rdata != kw_reg_addr(REG_ID_VALUE, 0)) fail("ID read in the first cycle after reset");
      if (id_req.a_edge != first_ar_edge)
        fail($sformatf("first AXI4-Lite address accepted at %0d, arready first high at %0d", id_req.a_edge,
                       first_ar_edge));
      if (stream.sent.size() == 0 || stream.sent[0].beat_edge[0] != first_ready_edge)
        fail($sformatf("first frame not accepted in the first cycle after reset: tready first high at %0d (%0d by the port tracker), %0d frames sent, first beat at %0d, %0d beats of %0d",
                       first_ready_edge, ready_edge_s, stream.sent.size(), stream.sent.size() ? stream.sent[0].beat_edge[0] : -1,
                       stream.sent.size() ? stream.sent[0].beats_sent : 0, stream.sent.size() ? stream.sent[0].beats() : 0));
    end
    $display("[tb] first transfers after reset at edge %0d", first_ready_edge);
    expect_reg(REG_CTX_STATUS, 0, 0, "CTX_STATUS after reset");
    expect_reg(REG_CTX_SWAP_SEQ, 0, 0, "CTX_SWAP_SEQ after reset");
    expect_reg(REG_IRQ_STATUS, 0, 0, "IRQ_STATUS after reset");
    expect_reg(REG_IRQ_ENABLE, 0, 0, "IRQ_ENABLE after reset");
    expect_reg(REG_FRAME_LEN, 0, 32'h300, "FRAME_LEN after reset");
    for (int i = 0; i < Instruments; i += 5) expect_reg(REG_CAM_CTRL, i, 0, "INST_CAM.CTRL after reset");
    while (!stream.idle()) @(posedge clk);

    // Arm the copy loaded before the reset without writing it
    program_globals(feed.global_cfg);
    foreach (feed.inst_key[i]) cam_commit(i, feed.inst_key[i], 1'b1, 1'b0);
    begin
      kw_axil_req arm_req;
      copy_img[1] = img_a;
      arm(img_a.crc(), 0, arm_req);
    end
    for (int i = half; i < items.size(); i++) begin
      if (items[i].frame == null) continue;
      while (stream.queue.size() > 64) @(posedge clk);
      stream.queue.push_back(make_frame(items[i].frame));
    end
    traffic_done = 1;
    drain();
    check_all("after reset");
  endtask

`include "tb_reset_tests.svh"
`include "tb_axil_tests.svh"
`include "tb_config_tests.svh"
`include "tb_ab_tests.svh"

  // Ladder model for one end of the score range
  function automatic kw_image new_ladder(string name, int side, bit pinned);
    kw_image img = new(name);
    kw_score_ladder ladder = new(feed, model_rng);
    ladder.side = side;
    ladder.pinned = pinned;
    ladder.draw(img);
    $display("[tb] %s: bias %0d, feature %0d at pool entry %0d, raw scores %0d to %0d", name, ladder.bias(),
             ladder.feature, ladder.pool_start, ladder.raw_lowest, ladder.raw_highest);
    return img;
  endfunction

  localparam int ScoreLowest = -(1 << 21);
  localparam int ScoreHighest = (1 << 21) - 1;
  localparam int ScoreClasses = 10;

  function automatic string score_class_name(int cls);
    case (cls)
      0: return "below lowest - 1";
      1: return "lowest - 1";
      2: return "lowest";
      3: return "lowest + 1";
      4: return "low half";
      5: return "high half";
      6: return "highest - 1";
      7: return "highest";
      8: return "highest + 1";
      default: return "above highest + 1";
    endcase
  endfunction

  function automatic bit limit_threshold(int threshold);
    return threshold inside {ScoreLowest, ScoreLowest + 1, ScoreHighest - 1, ScoreHighest};
  endfunction

  // Raw score before saturation, by its place against the two limits
  function automatic int score_class(int raw);
    if (raw < ScoreLowest - 1) return 0;
    if (raw <= ScoreLowest + 1) return raw - ScoreLowest + 2;
    if (raw < 0) return 4;
    if (raw < ScoreHighest - 1) return 5;
    if (raw <= ScoreHighest + 1) return raw - ScoreHighest + 7;
    return 9;
  endfunction

  // Every instrument with a threshold at or next to a limit must see every score class
  task automatic check_limit_reach();
    int unsigned seen[int][ScoreClasses];
    int unsigned actions[ScoreClasses][3];
    int unsigned checked = 0;
    int unsigned decided_by_saturation = 0;
    foreach (model.expected[i]) begin
      kw_expect r = model.expected[i];
      int unsigned inst = r.rec[12:5];
      int cls;
      if (r.rec[1:0] != KIND_DECISION || !(limit_threshold(r.buy) || limit_threshold(r.sell))) continue;
      cls = score_class(r.raw_score);
      if ((r.raw_score >= r.buy ? ACTION_BUY : r.raw_score <= r.sell ? ACTION_SELL : ACTION_PASS) != r.rec[4:3])
        decided_by_saturation++;
      if (!seen.exists(inst)) for (int c = 0; c < ScoreClasses; c++) seen[inst][c] = 0;
      seen[inst][cls]++;
      if (r.rec[4:3] < 3) actions[cls][r.rec[4:3]]++;
      checked++;
    end
    if (seen.size() == 0) board.error("score limits: no decision of an instrument with a limit threshold");
    // Only a buy threshold at the lowest score lets the raw score give another action
    if (decided_by_saturation == 0) board.error("score limits: no decision whose action depends on saturation");
    foreach (seen[inst])
      for (int c = 0; c < ScoreClasses; c++)
        if (seen[inst][c] == 0)
          board.error($sformatf("score limits: instrument %0d has no decision at score %s", inst,
                                score_class_name(c)));
    for (int c = 0; c < ScoreClasses; c++)
      $display("[tb] score %s: %0d pass, %0d buy, %0d sell", score_class_name(c), actions[c][ACTION_PASS],
               actions[c][ACTION_BUY], actions[c][ACTION_SELL]);
    $display("[tb] score limits: %0d decisions over %0d instruments with a limit threshold, %0d decided by saturation",
             checked, seen.size(), decided_by_saturation);
    if (board.errors.size() > 0) fail(board.errors[0]);
  endtask

  // Thresholds at the score limits: each ladder model in turn, every frame under each
  task automatic test_score_limits();
    int sides[4] = '{-1, 1, -1, 1};
    program_globals(feed.global_cfg);
    program_tables();
    foreach (sides[p]) begin
      kw_image img = new_ladder($sformatf("ladder%0d", p), sides[p], p < 2);
      while (!stream.idle()) @(posedge clk);
      swap_to(img);
      traffic_done = 0;
      fork
        begin
          feed_frames();
          traffic_done = 1;
        end
        run_actions();
      join
      $display("[tb] ladder%0d done: %0d frames sent", p, stream.sent.size());
    end
    drain();
    check_all("score limits");
    check_limit_reach();
  endtask

  // Model self-check against known values
  task automatic test_model_selfcheck();
    byte unsigned text[$];
    kw_image img = new("zero");
    string digits = "123456789";
    for (int i = 0; i < digits.len(); i++) text.push_back(digits.getc(i));
    if (kw_crc32::of_bytes(text) != 32'hCBF4_3926) fail("crc32 of 123456789");
    for (int w = 0; w < ImageWords; w++) img.set(w, 32'hFFFF_FFFF);
    $display("[tb] crc32 check value 0x%08h, all-ones image 0x%08h", kw_crc32::of_bytes(text), img.crc());
  endtask

  // Test selection
  bit dispatch = 1'b0;

  initial begin
    // Lower rst_n after time 0, so that the power-on reset is a falling edge before the first clock
    // edge. A reset that starts low gives the flops no event until that clock edge.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tkeep = '0;
    s_axis_tlast = 1'b0;
    s_axis_tuser = '0;
    s_axis_b_tvalid = 1'b0;
    s_axis_b_tdata = '0;
    s_axis_b_tkeep = '0;
    s_axis_b_tlast = 1'b0;
    s_axis_b_tuser = '0;
    m_log_tready = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_rready = 1'b0;
    edge_count = 0;
    in_reset = 1;
    finished = 0;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("FEED=%s", feed_path)) feed_path = "feed.txt";
    if (!$value$plusargs("FRAMES=%s", frames_path)) frames_path = "frames.txt";
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 4_000_000;
    if (!$value$plusargs("LOG_READY=%d", log_ready_pct)) log_ready_pct = 85;
    if (!$value$plusargs("SWAPS=%d", swaps_wanted)) swaps_wanted = 0;
    if (!$value$plusargs("FRESH_EVERY=%d", fresh_every)) fresh_every = 0;
    if (!$value$plusargs("PROGRESS=%d", progress_step)) progress_step = 100000;
    // Design assertions can be switched off to look past a known failure
    if ($test$plusargs("NO_RTL_ASSERT")) $assertoff(0, dut);
    log_hold = $test$plusargs("LOG_HOLD");
    loop_frames = $test$plusargs("LOOP");
    $display("[tb] test %s seed %0d", test_name, seed);

    rng = new(64'(seed));
    model_rng = new(64'(seed) ^ 64'h6D6F_6465_6C00_0000);
    traffic_rng = new(64'(seed) ^ 64'h7472_6166_6669_6300);
    feed = new();
    stream = new(rng);
    // Line B draws its filler bytes from a source of its own, so that line A's beats stay the same
    line_b_rng = new(64'(seed) ^ 64'h6C69_6E65_6200_0000);
    stream_b = new(line_b_rng);
    axil = new();
    axil.arm_addr = reg_addr(REG_CTX_ARM);
    monitor = new();
    model = new();
    board = new();
    stream.global_now = new();
    stream_b.global_now = stream.global_now;
    if (test_name != "model_selfcheck") begin
      string err;
      err = feed.read(feed_path);
      if (err != "") fail(err);
      err = read_frames(frames_path, feed.global_cfg, items);
      if (err != "") fail(err);
      $display("[tb] read %0d frame lines", items.size());
    end
    shape = new(feed.option("idle_max", 40), traffic_rng);
    begin
      int unsigned trace;
      if ($value$plusargs("TRACE=%d", trace)) model.trace = trace;
    end

    wait_cycles(4);
    rst_n <= 1'b1;
    wait_ready();
    dispatch = 1'b1;
  end

  // Run each test from a process of its own. Verilator inlines every task into its calling process,
  // so one process that could call every test became a single coroutine too large for the C++
  // compiler to build in reasonable time.
  function automatic bit directed_test(string name);
    case (name)
      "model_selfcheck",
      "registers",
      "swap",
      "accept_boundary",
      "swap_rejected",
      "reset",
      "reset_idle",
      "reset_frame",
      "reset_datagram",
      "reset_scan",
      "reset_drain",
      "reset_axil",
      "reset_log",
      "reset_first_cycle",
      "reset_pulse",
      "axil_handshake",
      "arm_pool",
      "swap_drain",
      "live_edges",
      "config_ordering",
      "fcs_state",
      "fcs_state_cam",
      "score_limits",
      "ab_reset": return 1;
      default: return 0;
    endcase
  endfunction

  task automatic finish_test();
    if (release_error != "") fail(release_error);
    pass();
  endtask

  initial begin
    wait (dispatch);
    if (test_name == "model_selfcheck") begin
      test_model_selfcheck();
      finish_test();
    end
  end

  initial begin
    wait (dispatch);
    if (test_name == "registers") begin
      test_registers();
      finish_test();
    end
  end

  initial begin
    wait (dispatch);
    if (test_name == "swap") begin
      test_swap();
      finish_test();
    end
  end

  initial begin
    wait (dispatch);
    if (test_name == "accept_boundary") begin
      test_accept_boundary();
      finish_test();
    end
  end

  initial begin
    wait (dispatch);
    if (test_name == "swap_rejected") begin
      test_swap_rejected();
      finish_test();
    end
  end

  initial begin
    wait (dispatch);
    if (test_name == "reset") begin
      test_reset();
      finish_test();
    end
  end

  initial begin
    wait (dispatch);
    if (test_name == "reset_idle") begin
      test_reset_idle();
      finish_test();
    end
  end

  initial begin
    wait (dispatch);
    if (test_name == "reset_frame") begin
      test_reset_frame();
      finish_test();
    end
  end

  initial begin
    wait (dispatch);
    if (test_name == "reset_datagram") begin
      test_reset_mid("datagram");
      finish_test();
    end
  end

  initial begin
    wait (dispatch);
    if (test_name == "reset_scan") begin
      test_reset_mid("scan");
      finish_test();
    end
  end

  initial begin
    wait (dispatch);
    if (test_name == "reset_drain") begin
      test_reset_mid("drain");
      finish_test();
    end
  end

  initial begin
    wait (dispatch);
    if (test_name == "reset_axil") begin
      test_reset_mid("axil");
      test_reset_live_write();
      finish_test();
    end
  end

  initial begin
    wait (dispatch);
    if (test_name == "reset_log") begin
      test_reset_mid("log");
      finish_test();
    end
  end

  initial begin
    wait (dispatch);
    if (test_name == "reset_first_cycle") begin
      test_reset_first_cycle();
      finish_test();
    end
  end

  initial begin
    wait (dispatch);
    if (test_name == "reset_pulse") begin
      test_reset_pulse();
      finish_test();
    end
  end

  initial begin
    wait (dispatch);
    if (test_name == "axil_handshake") begin
      test_axil_handshake();
      finish_test();
    end
  end

  initial begin
    wait (dispatch);
    if (test_name == "arm_pool") begin
      test_arm_pool();
      finish_test();
    end
  end

  initial begin
    wait (dispatch);
    if (test_name == "swap_drain") begin
      test_swap_drain();
      finish_test();
    end
  end

  initial begin
    wait (dispatch);
    if (test_name == "live_edges") begin
      test_live_edges();
      finish_test();
    end
  end

  initial begin
    wait (dispatch);
    if (test_name == "score_limits") begin
      test_score_limits();
      finish_test();
    end
  end

  initial begin
    wait (dispatch);
    if (test_name == "config_ordering") begin
      test_config_ordering();
      finish_test();
    end
  end

  initial begin
    wait (dispatch);
    if (test_name == "ab_reset") begin
      test_ab_reset();
      finish_test();
    end
  end

  // Two-line traffic tests share one body
  initial begin
    wait (dispatch);
    if (!directed_test(test_name) && test_name.substr(0, 2) == "ab_") begin
      ab_traffic(test_name != "ab_rate");
      if (test_name == "ab_line_down") check_line_down_irq();
      finish_test();
    end
  end

  initial begin
    wait (dispatch);
    if (!directed_test(test_name) && test_name.substr(0, 2) != "ab_") begin
      test_traffic();
      finish_test();
    end
  end

`include "tb_state_tests.svh"

endmodule
