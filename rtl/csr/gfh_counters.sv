// Bank of saturating event counters with a clear and a read port.
module gfh_counters
  import gfh_pkg::*;
#(
    localparam int unsigned IDX_W = $clog2(NCNT)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  cnt_inc_t             i_inc,
    input  logic                 i_clear,
    input  logic     [IDX_W-1:0] i_clear_idx,
    input  logic     [IDX_W-1:0] i_rd_idx,
    output logic     [     31:0] o_rd_data
);

  // INCREMENT REGISTER
  // The increments are registered at the block edge because they come from every unit.
  cnt_inc_t inc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) inc_r <= '0;
    else inc_r <= i_inc;
  end

  // COUNTERS
  // A clear that meets an increment keeps the increment.
  logic [NCNT-1:0][CNT_W-1:0] count_r;

  for (genvar i = 0; i < NCNT; i++) begin : g_count
    logic [CNT_W:0] sum;

    assign sum = {1'b0, count_r[i]} + (CNT_W + 1)'(inc_r[i]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) count_r[i] <= '0;
      else if (i_clear && (i_clear_idx == IDX_W'(i))) count_r[i] <= CNT_W'(inc_r[i]);
      else count_r[i] <= sum[CNT_W] ? '1 : sum[CNT_W-1:0];
    end
  end

  // READ
  assign o_rd_data = 32'(count_r[i_rd_idx]);

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar i = 0; i < NCNT; i++) begin : g_check
    a_monotonic :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_clear && (i_clear_idx == IDX_W'(i))) |=> count_r[i] >= $past(
        count_r[i]
    ))
    else $error("gfh_counters: counter %0d went down without a clear", i);
  end

  a_clear_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !$isunknown(i_clear_idx))
  else $error("gfh_counters: clear index unknown");
`endif

endmodule
