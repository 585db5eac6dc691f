module tb_comp;
  import gfh_pkg::*;
  import gfh_model_pkg::*;

  localparam int unsigned NPRBS = 6000;
  localparam int unsigned TIMEOUT_CYC = 400000;
  localparam int unsigned WORDS = 6;

  typedef struct {
    longint due;
    logic [WORDS-1:0][63:0] words;
    int width;
  } expect_t;

  logic                  clk = 1'b0;
  logic                  rst_n;
  logic                  in_valid;
  logic    [   RE_W-1:0] in_re;
  logic                  in_last;
  logic    [WIDTH_W-1:0] in_width;
  logic                  out_valid;
  logic    [       63:0] out_word;
  logic    [        2:0] out_word_idx;
  logic                  out_last;

  longint                cycle = 0;
  expect_t               pending          [$];
  int                    word_count = 0;
  int                    errors = 0;
  int                    checked = 0;
  int                    seed = 1;
  string                 first_error = "";

  always #1 clk = ~clk;

  gfh_bfp_comp dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_valid   (in_valid),
      .i_re      (in_re),
      .i_last    (in_last),
      .i_width   (in_width),
      .o_valid   (out_valid),
      .o_word    (out_word),
      .o_word_idx(out_word_idx),
      .o_last    (out_last)
  );

  // STIMULUS HELPERS
  function automatic logic [15:0] clip16(longint v);
    if (v > 32767) return 16'h7FFF;
    if (v < -32768) return 16'h8000;
    return 16'(v);
  endfunction

  function automatic logic [15:0] random_sample(int bits);
    longint span;
    span = longint'(1) << (bits - 1);
    return clip16(longint'($urandom_range(32'(2 * span - 1))) - span);
  endfunction

  // 24 values of one PRB, I0 Q0 I1 Q1 ...
  task automatic make_prb(input int mode, input int width, output logic [15:0] v[24]);
    int e;
    int hot;
    case (mode)
      // random magnitudes of every size
      0: begin
        int bits = 1 + $urandom_range(15);
        for (int i = 0; i < 24; i++) v[i] = random_sample(bits);
      end
      // full scale and saturating round-up
      1: for (int i = 0; i < 24; i++) v[i] = ($urandom_range(1) == 1) ? 16'h8000 : 16'h7FFF;
      // the largest value needs exactly w bits or w + 1 bits
      2: begin
        int bits = width + $urandom_range(1);
        if (bits > 16) bits = 16;
        for (int i = 0; i < 24; i++) v[i] = random_sample(bits);
        v[$urandom_range(23)] = ($urandom_range(1) == 1) ? 16'(-(longint'(1) << (bits - 1))) :
            16'((longint'(1) << (bits - 1)) - 1);
      end
      // rounding ties under an exponent set by one sample
      3: begin
        e   = 1 + $urandom_range(16 - width > 0 ? 16 - width - 1 : 0);
        hot = $urandom_range(23);
        for (int i = 0; i < 24; i++)
        v[i] = clip16(
            (longint'($urandom_range(
                32'((1 << (width - 1)) - 1))) * 2 + 1 -
                        (longint'(1) << (width - 1))) * (longint'(1) << (e - 1))
        );
        v[hot] = 16'(-(longint'(1) << (width + e - 2)) - 1);
      end
      // all zero, or a single small value
      4: begin
        for (int i = 0; i < 24; i++) v[i] = '0;
        if ($urandom_range(1) == 1)
          v[$urandom_range(23)] = ($urandom_range(1) == 1) ? 16'h0001 : 16'hFFFF;
      end
      default: for (int i = 0; i < 24; i++) v[i] = 16'($urandom);
    endcase
  endtask

  function automatic logic [WORDS-1:0][63:0] model_prb(int width, logic [15:0] v[24]);
    int unsigned re[M_PRB_RE];
    byte unsigned bytes[M_PRB_BYTES];
    logic [WORDS-1:0][63:0] words;
    for (int i = 0; i < M_PRB_RE; i++) re[i] = {v[2*i+1], v[2*i]};
    void'(gfh_dpi_compress_prb(width, re, bytes));
    for (int i = 0; i < M_PRB_BYTES; i++) words[i/8][8*(i%8)+:8] = bytes[i];
    return words;
  endfunction

  task automatic fail_now(string reason);
    $display("FAIL comp: %s", reason);
    $fatal(1);
  endtask

  // DRIVER
  task automatic drive_prbs(int count, int gap_percent, int mode, int width_fixed);
    logic [15:0] v[24];
    int width;
    int junk_width;
    expect_t e;
    for (int p = 0; p < count; p++) begin
      width = (width_fixed > 0) ? width_fixed : 8 + $urandom_range(8);
      junk_width = ($urandom_range(3) == 0);
      make_prb((mode < 0) ? $urandom_range(5) : mode, width, v);
      for (int i = 0; i < M_PRB_RE; i++) begin
        while ($urandom_range(
            99
        ) < gap_percent) begin
          in_valid <= 1'b0;
          in_last  <= 1'($urandom);
          in_re    <= $urandom;
          in_width <= WIDTH_W'($urandom);
          @(posedge clk);
        end
        in_valid <= 1'b1;
        in_re    <= {v[2*i+1], v[2*i]};
        in_last  <= (i == M_PRB_RE - 1);
        // the width is sampled with the first RE only
        in_width <= (i == 0 || !junk_width) ? WIDTH_W'(width) : WIDTH_W'($urandom);
        if (i == M_PRB_RE - 1) begin
          e.due   = cycle + 1 + COMP_LAT;
          e.words = model_prb(width, v);
          e.width = width;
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

  // REs offered in reset must be ignored, so random ones are driven
  task automatic reset_cycles(int count);
    rst_n <= 1'b0;
    @(posedge clk);
    pending.delete();
    word_count = 0;
    repeat (count) begin
      in_valid <= 1'($urandom);
      in_last  <= 1'($urandom);
      in_re    <= $urandom;
      @(posedge clk);
    end
    in_valid <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // A PRB cut by reset must not leak into the next one
  task automatic reset_inside_prb(int res);
    for (int i = 0; i < res; i++) begin
      in_valid <= 1'b1;
      in_re    <= 32'h8000_8000;
      in_last  <= 1'b0;
      in_width <= 5'd8;
      @(posedge clk);
    end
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
      if (pending.size() == 0 || (word_count == 0 && pending[0].due != cycle)) begin
        errors++;
        if (first_error == "")
          first_error = $sformatf(
              "o_valid at cycle %0d with no word due (next PRB due %0d)",
              cycle,
              (pending.size() > 0) ? pending[0].due : -1
          );
      end else begin
        if (out_word !== pending[0].words[word_count] || out_word_idx !== 3'(word_count) ||
            out_last !== (word_count == WORDS - 1)) begin
          errors++;
          if (first_error == "")
            first_error = $sformatf(
                "cycle %0d width %0d: word %h idx %0d last %b, expected %h idx %0d",
                cycle,
                pending[0].width,
                out_word,
                out_word_idx,
                out_last,
                pending[0].words[word_count],
                word_count
            );
        end
        word_count++;
        if (word_count == WORDS) begin
          word_count = 0;
          checked++;
          void'(pending.pop_front());
        end
      end
    end else if (rst_n && pending.size() > 0 && word_count == 0 && pending[0].due == cycle) begin
      errors++;
      if (first_error == "") first_error = $sformatf("no first word at cycle %0d", cycle);
      void'(pending.pop_front());
    end
    if (rst_n && pending.size() > 1 && word_count != 0 && pending[1].due == cycle) begin
      errors++;
      if (first_error == "")
        first_error = $sformatf(
            "cycle %0d: next PRB due with %0d words of the last one out", cycle, word_count
        );
    end
    if (cycle > TIMEOUT_CYC) fail_now("timeout");
  end

  // SEQUENCE
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_re    = '0;
    in_last  = 1'b0;
    in_width = 5'd9;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // every width and kind of PRB, back to back at one RE per cycle
    for (int width = WIDTH_MIN; width <= WIDTH_MAX; width++)
    for (int mode = 0; mode <= 5; mode++) drive_prbs(20, 0, mode, width);

    // gapped, then paced like capture with one RE every other cycle
    drive_prbs(500, 30, -1, 0);
    drive_prbs(500, 50, -1, 0);

    // reset with PRBs in flight and inside a PRB
    drive_prbs(10, 0, -1, 0);
    reset_cycles(3);
    drive_prbs(10, 0, -1, 0);
    reset_inside_prb(5);
    drive_prbs(10, 0, 0, 0);
    in_valid <= 1'b1;
    in_re    <= '0;
    in_last  <= 1'b0;
    @(posedge clk);
    reset_cycles(1);
    drive_prbs(100, 10, -1, 0);

    // long random run
    drive_prbs(NPRBS - 2210, 15, -1, 0);

    idle(COMP_LAT + 2 * WORDS + 4);
    if (pending.size() != 0) begin
      errors++;
      if (first_error == "") first_error = $sformatf("%0d PRBs never came out", pending.size());
    end
    if (errors != 0) fail_now($sformatf("%0d errors, first: %s", errors, first_error));
    $display("comp: %0d PRBs checked", checked);
    $display("PASS comp");
    $finish;
  end

endmodule
