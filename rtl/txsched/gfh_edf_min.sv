// Pipelined minimum over the valid keys of the queue heads, one tree level per stage.
module gfh_edf_min #(
    parameter  int unsigned KEY_W  = 34,
    parameter  int unsigned DATA_W = 3,
    parameter  int unsigned N      = 8,
    localparam int unsigned IDX_W  = $clog2(N)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [N-1:0]             i_valid,
    input logic [N-1:0][ KEY_W-1:0] i_key,
    input logic [N-1:0][DATA_W-1:0] i_data,

    output logic              o_valid,
    output logic [ IDX_W-1:0] o_index,
    output logic [ KEY_W-1:0] o_key,
    output logic [DATA_W-1:0] o_data
);

  localparam int unsigned NLEVEL = IDX_W;

  typedef struct packed {
    logic              valid;
    logic [IDX_W-1:0]  index;
    logic [KEY_W-1:0]  key;
    logic [DATA_W-1:0] data;
  } entry_t;

  // The smaller valid key wins, and the lower input on a tie.
  function automatic entry_t pick(input entry_t a, input entry_t b);
    if (!b.valid) return a;
    if (!a.valid) return b;
    return (b.key < a.key) ? b : a;
  endfunction

  // LEAVES
  entry_t [N-1:0] leaf;

  for (genvar i = 0; i < N; i++) begin : g_leaf
    assign leaf[i] = '{valid: i_valid[i], index: IDX_W'(i), key: i_key[i], data: i_data[i]};
  end

  // TREE LEVELS
  for (genvar l = 0; l < NLEVEL; l++) begin : g_level
    localparam int unsigned NOUT = N >> (l + 1);

    entry_t [2*NOUT-1:0] level_in;
    entry_t [  NOUT-1:0] level_r;

    if (l == 0) begin : g_from_leaf
      assign level_in = leaf;
    end else begin : g_from_level
      assign level_in = g_level[l-1].level_r;
    end

    always_ff @(posedge i_clk) begin
      for (int j = 0; j < NOUT; j++) begin
        if (!i_rst_n) level_r[j].valid <= 1'b0;
        else level_r[j] <= pick(level_in[2*j], level_in[2*j+1]);
      end
    end
  end

  assign o_valid = g_level[NLEVEL-1].level_r[0].valid;
  assign o_index = g_level[NLEVEL-1].level_r[0].index;
  assign o_key   = g_level[NLEVEL-1].level_r[0].key;
  assign o_data  = g_level[NLEVEL-1].level_r[0].data;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_output_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid))
  else $error("gfh_edf_min: unknown valid");
`endif

endmodule
