// Complex multiply-accumulate cell of the beamformer and combiner chains.
module gfh_cmac
  import gfh_pkg::*;
(
    input  logic                    i_clk,
    input  logic        [ RE_W-1:0] i_a,     // sample, I low
    input  logic        [ RE_W-1:0] i_w,     // weight, I low, with i_a
    input  logic signed [ACC_W-1:0] i_c_re,  // CMAC_LAT - 1 cycles after i_a
    input  logic signed [ACC_W-1:0] i_c_im,
    output logic signed [ACC_W-1:0] o_c_re,
    output logic signed [ACC_W-1:0] o_c_im
);

  localparam int unsigned HALF_W = SAMPLE_W / 2;
  localparam int unsigned LO_W = SAMPLE_W + HALF_W + 1;  // sample times unsigned low byte
  localparam int unsigned HI_W = SAMPLE_W + HALF_W;  // sample times signed high byte
  localparam int unsigned PROD_W = 2 * SAMPLE_W;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam int unsigned NPROD = 4;

  // Products in order ar*wr, ai*wi, ar*wi, ai*wr
  localparam int unsigned P_RR = 0;
  localparam int unsigned P_II = 1;
  localparam int unsigned P_RI = 2;
  localparam int unsigned P_IR = 3;

  logic        [   NPROD-1:0][SAMPLE_W-1:0] operand_a;
  logic        [   NPROD-1:0][SAMPLE_W-1:0] operand_w;
  logic        [   NPROD-1:0][SAMPLE_W-1:0] a_lo_r;
  logic        [   NPROD-1:0][SAMPLE_W-1:0] a_hi_r;
  logic        [    RE_W-1:0]               w_r;

  logic        [SAMPLE_W-1:0]               a_re;
  logic        [SAMPLE_W-1:0]               a_im;
  logic        [SAMPLE_W-1:0]               w_re;
  logic        [SAMPLE_W-1:0]               w_im;
  logic signed [    LO_W-1:0]               partial_lo_r[NPROD];
  logic signed [    HI_W-1:0]               partial_hi_r[NPROD];
  logic signed [  PROD_W-1:0]               prod_r      [NPROD];
  logic signed [   SUM_W-1:0]               sum_re_r;
  logic signed [   SUM_W-1:0]               sum_im_r;
  logic signed [   ACC_W-1:0]               acc_re_r;
  logic signed [   ACC_W-1:0]               acc_im_r;

  assign a_re = i_a[SAMPLE_W-1:0];
  assign a_im = i_a[RE_W-1:SAMPLE_W];
  assign w_re = w_r[SAMPLE_W-1:0];
  assign w_im = w_r[RE_W-1:SAMPLE_W];

  assign operand_a[P_RR] = a_re;
  assign operand_w[P_RR] = w_re;
  assign operand_a[P_II] = a_im;
  assign operand_w[P_II] = w_im;
  assign operand_a[P_RI] = a_re;
  assign operand_w[P_RI] = w_im;
  assign operand_a[P_IR] = a_im;
  assign operand_w[P_IR] = w_re;

  // OPERAND REGISTERS
  // Every partial multiplier takes its own copy of the sample. One flop shared by the 16 partial
  // multipliers of a chain stage missed setup at the slow corner through its buffer tree. The
  // keep on the block stops synthesis from merging the copies back, which a keep on the variable
  // does not.
  (* keep *)
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NPROD; p++) begin
      a_lo_r[p] <= operand_a[p];
      a_hi_r[p] <= operand_a[p];
    end
  end

  always_ff @(posedge i_clk) begin
    w_r <= i_w;
  end

  // MULTIPLY, PARTIAL PRODUCTS
  // The weight is split into a signed high byte and an unsigned low byte, so each half fits a
  // shorter multiplier and the full 16 x 16 product is finished by one add in the next stage.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NPROD; p++) begin
      partial_lo_r[p] <= $signed(a_lo_r[p]) * $signed({1'b0, operand_w[p][HALF_W-1:0]});
      partial_hi_r[p] <= $signed(a_hi_r[p]) * $signed(operand_w[p][SAMPLE_W-1:HALF_W]);
    end
  end

  // MULTIPLY, FINAL ADD
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NPROD; p++) begin
      prod_r[p] <= $signed({partial_hi_r[p], {HALF_W{1'b0}}}) + PROD_W'(partial_lo_r[p]);
    end
  end

  // COMPLEX SUM
  always_ff @(posedge i_clk) begin
    sum_re_r <= SUM_W'(prod_r[P_RR]) - SUM_W'(prod_r[P_II]);
    sum_im_r <= SUM_W'(prod_r[P_RI]) + SUM_W'(prod_r[P_IR]);
  end

  // ACCUMULATE
  always_ff @(posedge i_clk) begin
    acc_re_r <= ACC_W'(sum_re_r) + i_c_re;
    acc_im_r <= ACC_W'(sum_im_r) + i_c_im;
  end

  assign o_c_re = acc_re_r;
  assign o_c_im = acc_im_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Eight full-scale products, two beats of four lanes, plus the rounding bias must fit
  if (ACC_W < SUM_W + 3) begin : g_acc_width_check
    $error("gfh_cmac: ACC_W %0d too narrow for eight products", ACC_W);
  end
`endif

endmodule
