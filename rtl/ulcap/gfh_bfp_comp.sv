// Block floating point compressor for one layer, one PRB of 12 REs in, six 64-bit words out.
module gfh_bfp_comp
  import gfh_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic [   RE_W-1:0] i_re,
    input  logic               i_last,
    input  logic [WIDTH_W-1:0] i_width,
    output logic               o_valid,
    output logic [  MAC_W-1:0] o_word,
    output logic [        2:0] o_word_idx,
    output logic               o_last
);

  localparam int unsigned NVALUE = 2 * SC_PER_PRB;  // I0 Q0 I1 Q1 ... I11 Q11
  localparam int unsigned NWIDTH = WIDTH_MAX - WIDTH_MIN + 1;
  localparam int unsigned PRB_SLOT_W = NVALUE * SAMPLE_W;  // 48 bytes
  localparam int unsigned WORDS_PER_PRB = PRB_SLOT_W / MAC_W;  // 6
  localparam int unsigned RE_IDX_W = $clog2(SC_PER_PRB);
  localparam int unsigned MAG_W = SAMPLE_W - 1;
  localparam int unsigned BITS_W = $clog2(SAMPLE_W + 1);  // bits needed, 1..16
  localparam int unsigned SUM_W = SAMPLE_W + 1;

  typedef logic signed [SAMPLE_W-1:0] sample_t;

  // Magnitude bits of a sample: its sign bits removed, so its highest one sets the bits needed
  function automatic logic [MAG_W-1:0] magnitude(input logic [SAMPLE_W-1:0] value);
    return value[MAG_W-1:0] ^ {MAG_W{value[SAMPLE_W-1]}};
  endfunction

  function automatic logic [MAG_W-1:0] re_magnitude(input logic [RE_W-1:0] re);
    return magnitude(re[SAMPLE_W-1:0]) | magnitude(re[RE_W-1:SAMPLE_W]);
  endfunction

  // COLLECT
  logic [RE_IDX_W-1:0] re_idx_r;
  logic [   MAG_W-1:0] mag_or_r;
  logic [ WIDTH_W-1:0] width_r;
  logic [    RE_W-1:0] collect_r  [SC_PER_PRB-1];

  logic                first_re;
  logic [   MAG_W-1:0] mag_or_nxt;
  logic [ WIDTH_W-1:0] width_nxt;

  assign first_re   = (re_idx_r == '0);
  assign mag_or_nxt = (first_re ? '0 : mag_or_r) | re_magnitude(i_re);
  assign width_nxt  = first_re ? i_width : width_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) re_idx_r <= '0;
    else if (i_valid) begin
      if (i_last || re_idx_r == RE_IDX_W'(SC_PER_PRB - 1)) re_idx_r <= '0;
      else re_idx_r <= re_idx_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      mag_or_r <= mag_or_nxt;
      width_r  <= width_nxt;
    end
    if (i_valid && !i_last && re_idx_r != RE_IDX_W'(SC_PER_PRB - 1)) collect_r[re_idx_r] <= i_re;
  end

  // EXPONENT
  // The OR of the magnitudes has its highest one where the largest magnitude has it, so it
  // stands in for a running maximum of the bits needed.
  logic [BITS_W-1:0] bits_needed;
  logic [ EXP_W-1:0] exp_nxt;

  always_comb begin
    bits_needed = BITS_W'(1);
    for (int b = 0; b < MAG_W; b++) begin
      if (mag_or_nxt[b]) bits_needed = BITS_W'(b + 2);
    end
    exp_nxt = (bits_needed > BITS_W'(width_nxt)) ? EXP_W'(bits_needed - BITS_W'(width_nxt)) : '0;
  end

  // STAGE 1, PRB HOLD
  logic                  hold_valid_r;
  logic    [   RE_W-1:0] hold_re_r    [SC_PER_PRB];
  logic    [  EXP_W-1:0] hold_exp_r;
  logic    [WIDTH_W-1:0] hold_width_r;
  logic    [  SUM_W-1:0] hold_round_r;
  sample_t               hold_max_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hold_valid_r <= 1'b0;
    else hold_valid_r <= i_valid && i_last;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && i_last) begin
      for (int r = 0; r < SC_PER_PRB - 1; r++) hold_re_r[r] <= collect_r[r];
      hold_re_r[SC_PER_PRB-1] <= i_re;
      hold_exp_r <= exp_nxt;
      hold_width_r <= width_nxt;
      hold_round_r <= (exp_nxt == '0) ? '0 : SUM_W'(1) << (exp_nxt - 1'b1);
      hold_max_r <= sample_t'((SAMPLE_W'(1) << (width_nxt - 1'b1)) - 1'b1);
    end
  end

  // STAGE 2, ROUNDING ADD
  // The add and the shift sit in separate stages because the exponent steers 24 shifters and its
  // fanout alone takes a large part of the cycle.
  typedef logic signed [SUM_W-1:0] sum_t;

  logic                  sum_valid_r;
  logic    [  EXP_W-1:0] sum_exp_r;
  logic    [WIDTH_W-1:0] sum_width_r;
  sample_t               sum_max_r;
  sum_t                  sum_r       [NVALUE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sum_valid_r <= 1'b0;
    else sum_valid_r <= hold_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (hold_valid_r) begin
      for (int r = 0; r < SC_PER_PRB; r++) begin
        sum_r[2*r]   <= sum_t'(sample_t'(hold_re_r[r][SAMPLE_W-1:0])) + $signed(hold_round_r);
        sum_r[2*r+1] <= sum_t'(sample_t'(hold_re_r[r][RE_W-1:SAMPLE_W])) + $signed(hold_round_r);
      end
      sum_exp_r   <= hold_exp_r;
      sum_width_r <= hold_width_r;
      sum_max_r   <= hold_max_r;
    end
  end

  // STAGE 3, SHIFT AND SATURATE
  logic                  mant_valid_r;
  logic    [  EXP_W-1:0] mant_exp_r;
  logic    [WIDTH_W-1:0] mant_width_r;
  sample_t               mant_r       [NVALUE];

  function automatic sample_t saturate(input sum_t sum, input logic [EXP_W-1:0] exponent,
                                       input sample_t max);
    sum_t shifted;
    shifted = sum >>> exponent;
    if (shifted > sum_t'(max)) return max;
    if (shifted < ~sum_t'(max)) return ~max;
    return sample_t'(shifted);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mant_valid_r <= 1'b0;
    else mant_valid_r <= sum_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (sum_valid_r) begin
      for (int v = 0; v < NVALUE; v++) mant_r[v] <= saturate(sum_r[v], sum_exp_r, sum_max_r);
      mant_exp_r   <= sum_exp_r;
      mant_width_r <= sum_width_r;
    end
  end

  // STAGE 4, PACK
  // Byte n of the PRB slot sits at bits [8n+7:8n]. Below width 16 the exponent byte leads and
  // the mantissas follow as one bit string, most significant bit of each byte first.
  logic [NWIDTH-1:0][PRB_SLOT_W-1:0] packed_by_width;

  for (genvar gw = 0; gw < NWIDTH; gw++) begin : g_width
    localparam int unsigned W = WIDTH_MIN + gw;
    localparam int unsigned LEAD_BITS = (W == WIDTH_MAX) ? 0 : 8;

    logic [PRB_SLOT_W-1:0] slot_bits;

    always_comb begin
      slot_bits = '0;
      if (LEAD_BITS != 0) slot_bits[7:0] = 8'(mant_exp_r);
      for (int v = 0; v < NVALUE; v++) begin
        for (int k = 0; k < W; k++) begin
          slot_bits[((LEAD_BITS+v*W+k)/8)*8+7-(LEAD_BITS+v*W+k)%8] = mant_r[v][W-1-k];
        end
      end
    end

    assign packed_by_width[gw] = slot_bits;
  end

  logic [PRB_SLOT_W-1:0] pack_nxt;

  always_comb begin
    pack_nxt = '0;
    for (int w = 0; w < NWIDTH; w++) begin
      if (mant_width_r == WIDTH_W'(WIDTH_MIN + w)) pack_nxt = packed_by_width[w];
    end
  end

  // WORD OUTPUT
  logic                  out_valid_r;
  logic [           2:0] out_idx_r;
  logic [PRB_SLOT_W-1:0] out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_idx_r   <= '0;
    end else if (mant_valid_r) begin
      out_valid_r <= 1'b1;
      out_idx_r   <= '0;
    end else if (out_valid_r) begin
      out_valid_r <= (out_idx_r != 3'(WORDS_PER_PRB - 1));
      out_idx_r   <= out_idx_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mant_valid_r) out_r <= pack_nxt;
    else if (out_valid_r) out_r <= out_r >> MAC_W;
  end

  assign o_valid    = out_valid_r;
  assign o_word     = out_r[MAC_W-1:0];
  assign o_word_idx = out_idx_r;
  assign o_last     = out_valid_r && (out_idx_r == 3'(WORDS_PER_PRB - 1));

  // ASSERTIONS
`ifndef SYNTHESIS
  a_last_on_twelfth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_last == (re_idx_r == RE_IDX_W'(SC_PER_PRB - 1))))
  else $error("gfh_bfp_comp: i_last not on the 12th RE of a PRB");

  a_width_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && first_re |-> (i_width >= WIDTH_W'(WIDTH_MIN) && i_width <= WIDTH_W'(WIDTH_MAX)))
  else $error("gfh_bfp_comp: width %0d out of range", i_width);

  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mant_valid_r |-> !out_valid_r || o_last)
  else $error("gfh_bfp_comp: PRB output overlaps the previous one");

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_last |-> ##COMP_LAT o_valid && o_word_idx == '0)
  else $error("gfh_bfp_comp: first word not COMP_LAT cycles after i_last");
`endif

endmodule
