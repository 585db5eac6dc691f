module tb_comb;
  import gfh_pkg::*;
  import gfh_model_pkg::*;

  localparam int unsigned NSUBCARRIERS = 10000;
  localparam int unsigned TIMEOUT_CYC = 200000;

  typedef logic [RE_PER_BEAT-1:0][RE_W-1:0] beat_t;
  typedef logic [RE_PER_BEAT-1:0][NLAYER-1:0][RE_W-1:0] weight_t;
  typedef logic [NLAYER-1:0][RE_W-1:0] layer_re_t;
  typedef logic [RADIO_USER_W:0] user_t;

  typedef struct {
    longint    due;
    layer_re_t z;
    user_t     user;
  } expect_t;

  logic      clk = 1'b0;
  logic      rst_n;
  logic      in_valid;
  logic      in_first;
  beat_t     in_x;
  weight_t   in_w;
  user_t     in_user;
  logic      out_valid;
  layer_re_t out_y;
  user_t     out_user;

  longint    cycle = 0;
  expect_t   pending          [$];
  int        errors = 0;
  int        checked = 0;
  int        seed = 1;
  string     first_error = "";

  always #1 clk = ~clk;

  gfh_ul_combiner dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_first(in_first),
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

  // x[ant] and w[layer][ant] of one subcarrier
  task automatic make_subcarrier(input int mode, output logic [RE_W-1:0] x[NANT],
                                 output logic [RE_W-1:0] w[NLAYER][NANT]);
    int hot;
    for (int a = 0; a < NANT; a++) begin
      case (mode)
        4:
        x[a] = {
          16'($signed(2 * $urandom_range(63) + 1) - 64),
          16'($signed(2 * $urandom_range(63) + 1) - 64)
        };
        5: x[a] = random_re(1 + $urandom_range(1));
        6: x[a] = random_re(0);
        default: x[a] = random_re(mode);
      endcase
    end
    for (int l = 0; l < NLAYER; l++) begin
      // Odd samples against one weight of +-2^14 put the layer sum on a rounding tie
      hot = $urandom_range(NANT - 1);
      for (int a = 0; a < NANT; a++) begin
        case (mode)
          4: w[l][a] = (a == hot) ? {16'h0000, ($urandom_range(1) == 1) ? 16'h4000 : 16'hC000} : '0;
          5: w[l][a] = random_re(0);
          6: w[l][a] = random_re(1 + $urandom_range(1));
          default: w[l][a] = random_re(mode);
        endcase
      end
    end
  endtask

  function automatic layer_re_t model_subcarrier(logic [RE_W-1:0] x[NANT],
                                                 logic [RE_W-1:0] w[NLAYER][NANT]);
    int unsigned mx[ 8];
    int unsigned mw[32];
    int unsigned mz[ 4];
    layer_re_t   z;
    for (int a = 0; a < NANT; a++) mx[a] = x[a];
    for (int l = 0; l < NLAYER; l++) for (int a = 0; a < NANT; a++) mw[l*NANT+a] = w[l][a];
    gfh_dpi_combine(mx, mw, mz);
    for (int l = 0; l < NLAYER; l++) z[l] = mz[l];
    return z;
  endfunction

  task automatic fail_now(string reason);
    $display("FAIL comb: %s", reason);
    $fatal(1);
  endtask

  // DRIVER
  task automatic gap(int gap_percent);
    while ($urandom_range(
        99
    ) < gap_percent) begin
      in_valid <= 1'b0;
      in_first <= 1'($urandom);
      in_x     <= beat_t'({$urandom, $urandom, $urandom, $urandom});
      @(posedge clk);
    end
  endtask

  task automatic drive_subcarriers(int count, int gap_percent, int mode);
    logic [RE_W-1:0] x[NANT];
    logic [RE_W-1:0] w[NLAYER][NANT];
    beat_t bx;
    weight_t bw;
    user_t user;
    expect_t e;
    for (int i = 0; i < count; i++) begin
      make_subcarrier((mode < 0) ? $urandom_range(6) : mode, x, w);
      for (int h = 0; h < 2; h++) begin
        gap(gap_percent);
        for (int k = 0; k < RE_PER_BEAT; k++) begin
          bx[k] = x[4*h+k];
          for (int l = 0; l < NLAYER; l++) bw[k][l] = w[l][4*h+k];
        end
        user = user_t'($urandom);
        in_valid <= 1'b1;
        in_first <= (h == 0);
        in_x     <= bx;
        in_w     <= bw;
        in_user  <= user;
        if (h == 1) begin
          e.due  = cycle + 1 + COMB_LAT;
          e.z    = model_subcarrier(x, w);
          e.user = user;
          pending.push_back(e);
        end
        @(posedge clk);
      end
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
      in_first <= 1'($urandom);
      in_x     <= beat_t'({$urandom, $urandom, $urandom, $urandom});
      @(posedge clk);
    end
    in_valid <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // A first beat cut off by reset must not leak into the next subcarrier
  task automatic reset_after_first_beat();
    logic [RE_W-1:0] x[NANT];
    logic [RE_W-1:0] w[NLAYER][NANT];
    beat_t bx;
    weight_t bw;
    make_subcarrier(0, x, w);
    for (int k = 0; k < RE_PER_BEAT; k++) begin
      bx[k] = x[k];
      for (int l = 0; l < NLAYER; l++) bw[k][l] = w[l][k];
    end
    in_valid <= 1'b1;
    in_first <= 1'b1;
    in_x     <= bx;
    in_w     <= bw;
    @(posedge clk);
    reset_cycles(2);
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
              "o_valid at cycle %0d with no subcarrier due (next due %0d)",
              cycle,
              (pending.size() > 0) ? pending[0].due : -1
          );
      end else begin
        expect_t e;
        e = pending.pop_front();
        checked++;
        if (out_y !== e.z || out_user !== e.user) begin
          errors++;
          if (first_error == "")
            first_error = $sformatf(
                "cycle %0d: o_y %h o_user %h, expected %h %h", cycle, out_y, out_user, e.z, e.user
            );
        end
      end
    end else if (rst_n && pending.size() > 0 && pending[0].due == cycle) begin
      errors++;
      if (first_error == "")
        first_error = $sformatf("o_valid low at cycle %0d, subcarrier due", cycle);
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
    in_first = 1'b0;
    in_x     = '0;
    in_w     = '0;
    in_user  = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // corner values, back to back
    for (int mode = 1; mode <= 6; mode++) drive_subcarriers(100, 0, mode);
    drive_subcarriers(300, 0, 0);

    // gapped patterns, including gaps between the two beats of a subcarrier
    drive_subcarriers(1000, 30, -1);
    drive_subcarriers(1000, 80, -1);

    // reset with subcarriers in flight and after a lone first beat
    drive_subcarriers(30, 0, 0);
    reset_cycles(3);
    drive_subcarriers(30, 0, 0);
    reset_after_first_beat();
    drive_subcarriers(30, 0, -1);
    drive_subcarriers(5, 50, -1);
    reset_cycles(1);
    drive_subcarriers(200, 10, -1);

    // long random run
    drive_subcarriers(NSUBCARRIERS - 3295, 20, -1);

    idle(COMB_LAT + 4);
    if (pending.size() != 0) begin
      errors++;
      if (first_error == "")
        first_error = $sformatf("%0d subcarriers never came out", pending.size());
    end
    if (errors != 0) fail_now($sformatf("%0d errors, first: %s", errors, first_error));
    $display("comb: %0d subcarriers checked", checked);
    $display("PASS comb");
    $finish;
  end

endmodule
