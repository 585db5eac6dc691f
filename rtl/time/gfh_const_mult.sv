// Fixed-latency multiply by a constant and shift right, (x * MULT) >> SHIFT.
module gfh_const_mult #(
    parameter int unsigned IN_W = 24,
    parameter int unsigned OUT_W = 24,
    parameter int unsigned SHIFT = 32,
    parameter logic [63:0] MULT = 64'd2638827907,
    localparam int unsigned PROD_W = SHIFT + OUT_W
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  logic [ IN_W-1:0] i_x,
    output logic             o_valid,
    output logic [OUT_W-1:0] o_y
);

  // TREE SHAPE
  function automatic int unsigned term_count();
    int unsigned count = 0;
    for (int b = 0; b < 64; b++) if (MULT[b]) count++;
    return count;
  endfunction

  // Bit position of the index-th set bit of MULT
  function automatic int unsigned term_shift(int unsigned index);
    int unsigned count = 0;
    int unsigned shift = 0;
    for (int b = 0; b < 64; b++) begin
      if (MULT[b]) begin
        if (count == index) shift = b;
        count++;
      end
    end
    return shift;
  endfunction

  function automatic int unsigned rows_at(int unsigned level);
    int unsigned rows = (term_count() < 2) ? 2 : term_count();
    for (int unsigned l = 0; l < level; l++) rows = 2 * (rows / 3) + rows % 3;
    return rows;
  endfunction

  function automatic int unsigned level_count();
    int unsigned level = 0;
    while (rows_at(level) > 2) level++;
    return level;
  endfunction

  localparam int unsigned NTERM = term_count();
  localparam int unsigned NROW = rows_at(0);
  localparam int unsigned NLEVEL = level_count();

  // PARTIAL PRODUCTS
  logic [NROW-1:0][PROD_W-1:0] terms;

  for (genvar t = 0; t < NROW; t++) begin : g_term
    if (t < NTERM) begin : g_shifted
      assign terms[t] = PROD_W'(i_x) << term_shift(t);
    end else begin : g_zero
      assign terms[t] = '0;
    end
  end

  // CARRY-SAVE TREE
  // Every row is kept modulo 2^PROD_W, which is exact because the full product of an input in
  // the stated range is below 2^PROD_W.
  for (genvar l = 0; l < NLEVEL; l++) begin : g_level
    localparam int unsigned NIN = rows_at(l);
    localparam int unsigned NGROUP = NIN / 3;
    localparam int unsigned NOUT = rows_at(l + 1);

    logic [ NIN-1:0][PROD_W-1:0] rows_in;
    logic [NOUT-1:0][PROD_W-1:0] rows_out;

    if (l == 0) begin : g_first
      assign rows_in = terms;
    end else begin : g_next
      assign rows_in = g_level[l-1].rows_out;
    end

    for (genvar g = 0; g < NGROUP; g++) begin : g_csa
      logic [PROD_W-1:0] a;
      logic [PROD_W-1:0] b;
      logic [PROD_W-1:0] c;

      assign a = rows_in[3*g];
      assign b = rows_in[3*g+1];
      assign c = rows_in[3*g+2];
      assign rows_out[2*g] = a ^ b ^ c;
      assign rows_out[2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
    end

    for (genvar r = 0; r < NIN % 3; r++) begin : g_pass
      assign rows_out[2*NGROUP+r] = rows_in[3*NGROUP+r];
    end
  end

  logic [1:0][PROD_W-1:0] tree_out;

  if (NLEVEL == 0) begin : g_no_tree
    assign tree_out = terms;
  end else begin : g_tree
    assign tree_out = g_level[NLEVEL-1].rows_out;
  end

  // STAGE 1, CARRY-SAVE RESULT
  logic [PROD_W-1:0] sum_r;
  logic [PROD_W-1:0] carry_r;

  always_ff @(posedge i_clk) begin
    sum_r   <= tree_out[0];
    carry_r <= tree_out[1];
  end

  // STAGE 2, CARRY OUT OF THE DISCARDED LOW BITS
  // The low bits only feed one carry into bit SHIFT, so they are compared rather than added.
  logic             low_carry_r;
  logic [OUT_W-1:0] high_sum_r;
  logic [OUT_W-1:0] high_carry_r;

  always_ff @(posedge i_clk) begin
    low_carry_r  <= sum_r[SHIFT-1:0] > ~carry_r[SHIFT-1:0];
    high_sum_r   <= sum_r[PROD_W-1:SHIFT];
    high_carry_r <= carry_r[PROD_W-1:SHIFT];
  end

  // STAGE 3, HIGH ADD
  // The low carry enters as the carry-in of one adder, through an extra bit at the bottom.
  logic [OUT_W-1:0] y_r;

  always_ff @(posedge i_clk) begin
    y_r <= OUT_W'(({high_sum_r, 1'b1} + {high_carry_r, low_carry_r}) >> 1);
  end

  assign o_y = y_r;

  // VALID PIPELINE
  logic [2:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[1:0], i_valid};
  end

  assign o_valid = valid_r[2];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (SHIFT > 0 && NTERM > 0)
    else $error("gfh_const_mult: SHIFT and MULT must be non-zero");
  end

  a_input_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_x))
  else $error("gfh_const_mult: unknown input");
`endif

endmodule
