`timescale 1ps / 1ps
module tb_ing;
  import gfh_pkg::*;
  import gfh_model_pkg::*;

  localparam int unsigned NFRAMES = 600;
  localparam int unsigned TIMEOUT_CYC = 400000;
  localparam int unsigned STALL_MAX = 48;  // longest run of low i_up_ready, core cycles
  localparam int unsigned MAX_PRBS = 8;
  localparam int unsigned WIDTH = 9;
  localparam int unsigned ETHERTYPE = 16'h88B5;
  localparam int unsigned MSG_TYPE_DL_U = 2;

  typedef struct {
    int stream;
    int sym_idx;
    int start_prb;
    int num_prb;
    byte unsigned payload[$];
  } message_t;

  logic clk = 1'b0;
  logic mac_clk = 1'b0;
  logic rst_n = 1'b0;
  logic mac_rst_n = 1'b0;

  logic mac_tvalid;
  logic [MAC_W-1:0] mac_tdata;
  logic [MAC_KEEP_W-1:0] mac_tkeep;
  logic mac_tlast;
  tb_state_t tbs;
  cfg_t cfg;
  car_cfg_sched_t [NCARRIER-1:0] car;
  logic cp_valid;
  logic cp_ul;
  cplane_rec_t cp_rec;
  logic up_valid;
  logic [MAC_W-1:0] up_data;
  logic [3:0] up_bytes;
  logic up_first;
  logic up_last;
  logic [STREAM_W-1:0] up_stream;
  sym_idx_t up_sym_idx;
  logic [PRB_W-1:0] up_start_prb;
  logic [NPRB_W-1:0] up_num_prb;
  logic [WIDTH_W-1:0] up_width;
  time_t up_arrival;
  logic up_ready;
  cnt_inc_t cnt_inc;
  logic [IRQ_W-1:0] irq_evt;

  longint cycle = 0;
  int seed = 1;
  message_t expected[$];
  message_t current;
  bit in_message = 0;
  int checked = 0;
  int long_stalls = 0;
  int seq[NSTREAM];

  always #814 clk = ~clk;
  always #1280 mac_clk = ~mac_clk;

  gfh_ingress dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_mac_clk       (mac_clk),
      .i_mac_rst_n     (mac_rst_n),
      .i_mac_rx_tvalid (mac_tvalid),
      .i_mac_rx_tdata  (mac_tdata),
      .i_mac_rx_tkeep  (mac_tkeep),
      .i_mac_rx_tlast  (mac_tlast),
      .i_mac_rx_tuser  (1'b0),
      .i_tb            (tbs),
      .i_cfg           (cfg),
      .i_car           (car),
      .o_cp_valid      (cp_valid),
      .o_cp_ul         (cp_ul),
      .o_cp_rec        (cp_rec),
      .o_up_valid      (up_valid),
      .o_up_data       (up_data),
      .o_up_bytes      (up_bytes),
      .o_up_first      (up_first),
      .o_up_last       (up_last),
      .o_up_stream     (up_stream),
      .o_up_sym_idx    (up_sym_idx),
      .o_up_start_prb  (up_start_prb),
      .o_up_num_prb    (up_num_prb),
      .o_up_width      (up_width),
      .o_up_arrival    (up_arrival),
      .i_up_ready      (up_ready),
      .i_exp_ovf       (1'b0),
      .i_exp_ovf_stream('0),
      .o_cnt_inc       (cnt_inc),
      .o_irq_evt       (irq_evt)
  );

  function automatic void fail(string reason);
    $display("FAIL ing: %s", reason);
    $fatal(1);
  endfunction

  // SHARED STATE
  // Carrier 0 at 273 PRBs, 4 layers and width 9 in every slot, carrier 1 disabled
  initial begin
    cfg = '0;
    cfg.ethertype = 16'(ETHERTYPE);
    car = '0;
    car[0].new_cfg = '{prb: NPRB_W'(273), layers: 3'd4, width: WIDTH_W'(WIDTH)};
    car[0].old_cfg = car[0].new_cfg;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    tbs <= '0;
    tbs.locked <= 1'b1;
    tbs.now <= time_t'(cycle % longint'(PERIOD_CYC));
  end

  // MESSAGES
  // A DL U-plane message of carrier 0 as frame bytes, from the framing of the interface
  // specification, with a tag on about one frame in four
  function automatic void make_frame(output byte unsigned frame[$], output message_t msg);
    int slot;
    int start_sym;
    int width_bytes;
    int length;
    bit with_tag;
    msg.stream = $urandom_range(NLAYER - 1);
    msg.num_prb = $urandom_range(MAX_PRBS, 1);
    msg.start_prb = $urandom_range(273 - msg.num_prb);
    slot = $urandom_range(SLOT_PER_PERIOD - 1);
    start_sym = $urandom_range(13);
    msg.sym_idx = slot * 14 + start_sym;
    width_bytes = gfh_dpi_prb_bytes(WIDTH);
    msg.payload = {};
    for (int i = 0; i < msg.num_prb * width_bytes; i++) msg.payload.push_back(8'($urandom));
    with_tag = $urandom_range(3) == 0;

    frame = {};
    for (int i = 0; i < 12; i++) frame.push_back(8'($urandom));
    if (with_tag) frame = {frame, 8'h81, 8'h00, 8'($urandom_range(15)), 8'($urandom)};
    frame = {frame, 8'(ETHERTYPE >> 8), 8'(ETHERTYPE)};
    frame.push_back(8'((1 << 4) | MSG_TYPE_DL_U));
    frame.push_back(8'(msg.stream));
    frame.push_back(8'(seq[msg.stream]));
    seq[msg.stream]++;
    frame.push_back(8'(slot / 20));
    frame.push_back(8'((((slot % 20) / 2) << 4) | (slot % 2)));
    frame.push_back(8'((start_sym << 4) | 1));
    frame = {frame, 8'($urandom_range(15)), 8'($urandom)};
    frame = {frame, 8'(msg.start_prb >> 8), 8'(msg.start_prb), 8'(msg.num_prb >> 8), 8'(msg.num_prb)};
    frame = {frame, 8'(WIDTH), 8'h00, 8'h00, 8'h00};
    frame = {frame, msg.payload};
    length = frame.size() < 60 ? 60 : frame.size();
    while (frame.size() < length) frame.push_back(8'h00);
  endfunction

  // MAC RX at line rate, in bursts with idle gaps that keep the load below the drain rate
  task automatic send_frame(byte unsigned frame[$]);
    for (int b = 0; b < frame.size(); b += 8) begin
      @(posedge mac_clk);
      mac_tvalid <= 1'b1;
      mac_tlast  <= (b + 8 >= frame.size());
      for (int k = 0; k < 8; k++) begin
        mac_tdata[8*k+:8] <= (b + k < frame.size()) ? frame[b+k] : 8'h00;
        mac_tkeep[k] <= (b + k < frame.size());
      end
    end
    @(posedge mac_clk);
    mac_tvalid <= 1'b0;
    mac_tlast  <= 1'b0;
    if ($urandom_range(1) == 1) repeat ($urandom_range(3 * frame.size() / 8)) @(posedge mac_clk);
  endtask

  // U-PLANE SINK
  // Ready low in runs of up to STALL_MAX cycles, so the streamer often holds the end of a frame
  // while the next header is already read and decided
  int stall_left = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      up_ready <= 1'b0;
    end else if (stall_left > 0) begin
      stall_left <= stall_left - 1;
      up_ready <= 1'b0;
    end else if ($urandom_range(99) < 3) begin
      stall_left <= $urandom_range(STALL_MAX, 1);
      if (up_valid && up_last) long_stalls++;
      up_ready <= 1'b0;
    end else begin
      up_ready <= 1'b1;
    end
  end

  // SCOREBOARD
  always @(posedge clk) begin
    if (rst_n && up_valid && up_ready) begin
      if (up_bytes == 0 || up_bytes > 8) fail($sformatf("beat of %0d bytes", up_bytes));
      if (up_first) begin
        if (in_message) fail("message started before the last one ended");
        if (expected.size() == 0) fail("message nobody sent");
        current = expected.pop_front();
        in_message = 1;
        if (int'(up_stream) != current.stream || int'(up_sym_idx) != current.sym_idx ||
            int'(up_start_prb) != current.start_prb || int'(up_num_prb) != current.num_prb ||
            int'(up_width) != WIDTH)
          fail($sformatf(
               "message %0d context: stream %0d symbol %0d PRBs %0d+%0d width %0d, sent %0d %0d %0d+%0d %0d",
               checked, up_stream, up_sym_idx, up_start_prb, up_num_prb, up_width, current.stream,
               current.sym_idx, current.start_prb, current.num_prb, WIDTH));
      end
      if (!in_message) fail("payload beat outside a message");
      for (int k = 0; k < int'(up_bytes); k++) begin
        if (current.payload.size() == 0) fail($sformatf("message %0d longer than sent", checked));
        if (up_data[8*k+:8] != current.payload.pop_front())
          fail($sformatf("message %0d: payload byte differs", checked));
      end
      if (up_last) begin
        if (current.payload.size() != 0)
          fail($sformatf("message %0d ends %0d bytes short", checked, current.payload.size()));
        in_message = 0;
        checked++;
      end
    end
  end

  // Every receive event other than an accepted message is an error here
  always @(posedge clk) begin
    if (rst_n && cp_valid) fail("C-plane record from a U-plane frame");
  end

  // TEST
  initial begin
    byte unsigned frame[$];
    message_t msg;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    mac_tvalid = 1'b0;
    mac_tlast  = 1'b0;
    mac_tdata  = '0;
    mac_tkeep  = '0;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    mac_rst_n <= 1'b1;
    repeat (200) @(posedge clk);

    for (int f = 0; f < NFRAMES; f++) begin
      make_frame(frame, msg);
      expected.push_back(msg);
      send_frame(frame);
    end
    while (checked < NFRAMES && cycle < TIMEOUT_CYC) @(posedge clk);
    if (checked < NFRAMES) fail($sformatf("%0d of %0d messages after %0d cycles", checked, NFRAMES, cycle));
    if (long_stalls == 0) fail("no stall met the end of a message");
    $display("ing: %0d messages checked, %0d stalls at a last beat", checked, long_stalls);
    $display("PASS ing");
    $finish;
  end

  initial begin
    #(64'd814 * 2 * TIMEOUT_CYC);
    fail("watchdog");
  end

endmodule
