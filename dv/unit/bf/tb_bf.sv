module tb_bf;
  import gfh_pkg::*;
  import gfh_model_pkg::*;

  localparam int unsigned NBEATS = 20000;
  localparam int unsigned TIMEOUT_CYC = 200000;

  typedef logic [NLAYER-1:0][RE_W-1:0] layer_re_t;
  typedef logic [NLAYER-1:0][RE_PER_BEAT-1:0][RE_W-1:0] weight_t;
  typedef logic [RE_PER_BEAT-1:0][RE_W-1:0] beat_t;
  typedef logic [RADIO_USER_W:0] user_t;

  typedef struct {
    longint due;
    beat_t  y;
    user_t  user;
  } expect_t;

  logic      clk = 1'b0;
  logic      rst_n;
  logic      in_valid;
  layer_re_t in_x;
  weight_t   in_w;
  user_t     in_user;
  logic      out_valid;
  beat_t     out_y;
  user_t     out_user;

  longint    cycle = 0;
  expect_t   pending          [$];
  int        errors = 0;
  int        checked = 0;
  int        seed = 1;
  string     first_error = "";

  always #1 clk = ~clk;

  gfh_dl_beamformer dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_x    (in_x),
      .i_w    (in_w),
      .i_user (in_user),
      .o_valid(out_valid),
      .o_y    (out_y),
      .o_user (out_user)
  );

  // STIMULUS HELPERS
  function automatic logic [RE_W-1:0] random_re(int mode);
    logic [15:0] re;
    logic [15:0] im;
    case (mode)
      0: return $urandom;
      1: return 32'h8000_8000;
      2: begin
        re = ($urandom_range(1) == 1) ? 16'h8000 : 16'h7FFF;
        im = ($urandom_range(1) == 1) ? 16'h8000 : 16'h7FFF;
        return {im, re};
      end
      3: begin
        re = 16'($signed($urandom_range(200)) - 100);
        im = 16'($signed($urandom_range(200)) - 100);
        return {im, re};
      end
      default: return '0;
    endcase
  endfunction

  // Odd small samples against weights of 2^14 put every sum exactly on a rounding tie
  task automatic make_ties(output layer_re_t x, output weight_t w);
    for (int l = 0; l < NLAYER; l++) begin
      x[l] = {
        16'($signed(2 * $urandom_range(63) + 1) - 64), 16'($signed(2 * $urandom_range(63) + 1) - 64)
      };
      for (int k = 0; k < RE_PER_BEAT; k++) begin
        w[l][k] = (l == int'(k)) ? {16'h0000, ($urandom_range(1) == 1) ? 16'h4000 : 16'hC000} : '0;
      end
    end
  endtask

  task automatic make_beat(input int mode, output layer_re_t x, output weight_t w);
    case (mode)
      0, 1, 2, 3: begin
        for (int l = 0; l < NLAYER; l++) begin
          x[l] = random_re(mode);
          for (int k = 0; k < RE_PER_BEAT; k++) w[l][k] = random_re(mode);
        end
      end
      4: make_ties(x, w);
      5: begin
        // full-scale inputs against random weights, and the reverse
        for (int l = 0; l < NLAYER; l++) begin
          x[l] = random_re(1 + $urandom_range(1));
          for (int k = 0; k < RE_PER_BEAT; k++) w[l][k] = random_re(0);
        end
      end
      default: begin
        for (int l = 0; l < NLAYER; l++) begin
          x[l] = random_re(0);
          for (int k = 0; k < RE_PER_BEAT; k++) w[l][k] = random_re(1 + $urandom_range(1));
        end
      end
    endcase
  endtask

  function automatic beat_t model_beat(layer_re_t x, weight_t w);
    int unsigned mx[4];
    int unsigned mw[16];
    int unsigned my[4];
    beat_t y;
    for (int l = 0; l < NLAYER; l++) begin
      mx[l] = x[l];
      for (int k = 0; k < RE_PER_BEAT; k++) mw[l*4+k] = w[l][k];
    end
    gfh_dpi_beamform(mx, mw, my);
    for (int k = 0; k < RE_PER_BEAT; k++) y[k] = my[k];
    return y;
  endfunction

  task automatic fail_now(string reason);
    $display("FAIL bf: %s", reason);
    $fatal(1);
  endtask

  // DRIVER
  task automatic drive_beats(int count, int gap_percent, int mode);
    layer_re_t x;
    weight_t w;
    user_t user;
    expect_t e;
    for (int i = 0; i < count; i++) begin
      while ($urandom_range(
          99
      ) < gap_percent) begin
        in_valid <= 1'b0;
        in_x     <= layer_re_t'({$urandom, $urandom, $urandom, $urandom});
        @(posedge clk);
      end
      make_beat((mode < 0) ? $urandom_range(6) : mode, x, w);
      user = user_t'($urandom);
      in_valid <= 1'b1;
      in_x     <= x;
      in_w     <= w;
      in_user  <= user;
      e.due  = cycle + 1 + BF_LAT;
      e.y    = model_beat(x, w);
      e.user = user;
      pending.push_back(e);
      @(posedge clk);
    end
  endtask

  task automatic idle(int count);
    in_valid <= 1'b0;
    repeat (count) @(posedge clk);
  endtask

  // Beats offered in reset must be ignored, so random ones are driven
  task automatic reset_cycles(int count);
    rst_n <= 1'b0;
    @(posedge clk);
    pending.delete();
    repeat (count) begin
      in_valid <= 1'($urandom);
      in_x     <= layer_re_t'({$urandom, $urandom, $urandom, $urandom});
      @(posedge clk);
    end
    in_valid <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // MONITOR
  logic rst_n_seen = 1'b1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n_seen <= rst_n;
    if (!rst_n && !rst_n_seen && out_valid) begin
      errors++;
      if (first_error == "") first_error = $sformatf("o_valid in reset at cycle %0d", cycle);
    end
    if (rst_n && out_valid) begin
      if (pending.size() == 0 || pending[0].due != cycle) begin
        errors++;
        if (first_error == "")
          first_error = $sformatf(
              "o_valid at cycle %0d with no beat due (next due %0d)",
              cycle,
              (pending.size() > 0) ? pending[0].due : -1
          );
      end else begin
        expect_t e;
        e = pending.pop_front();
        checked++;
        if (out_y !== e.y || out_user !== e.user) begin
          errors++;
          if (first_error == "")
            first_error = $sformatf(
                "cycle %0d: o_y %h o_user %h, expected %h %h", cycle, out_y, out_user, e.y, e.user
            );
        end
      end
    end else if (rst_n && pending.size() > 0 && pending[0].due == cycle) begin
      errors++;
      if (first_error == "") first_error = $sformatf("o_valid low at cycle %0d, beat due", cycle);
      void'(pending.pop_front());
    end
    if (cycle > TIMEOUT_CYC) fail_now("timeout");
  end

  // SEQUENCE
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_x     = '0;
    in_w     = '0;
    in_user  = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // corner values, back to back
    for (int mode = 1; mode <= 6; mode++) drive_beats(200, 0, mode);
    drive_beats(500, 0, 0);

    // gapped and random patterns
    drive_beats(2000, 30, -1);
    drive_beats(2000, 80, -1);

    // reset with beats in flight, then traffic in the first cycle after it
    drive_beats(50, 0, 0);
    reset_cycles(3);
    drive_beats(50, 0, 0);
    drive_beats(20, 0, -1);
    reset_cycles(1);
    drive_beats(300, 10, -1);

    // long random run
    drive_beats(NBEATS - 5370, 20, -1);

    idle(BF_LAT + 4);
    if (pending.size() != 0) begin
      errors++;
      if (first_error == "") first_error = $sformatf("%0d beats never came out", pending.size());
    end
    if (errors != 0) fail_now($sformatf("%0d errors, first: %s", errors, first_error));
    $display("bf: %0d beats checked", checked);
    $display("PASS bf");
    $finish;
  end

endmodule
