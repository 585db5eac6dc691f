// Single-port RAM wrapper with one-cycle read latency and no write mask.
module gfh_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 128,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // Arrays above the flow's memory limit go to ASAP7 macros when GFH_ASAP7_MACROS is defined.
`ifdef GFH_ASAP7_MACROS
  localparam bit USE_MACROS = (DEPTH * WIDTH > 4096);

  // MACRO SHAPES
  localparam gfh_ram_pkg::shape_list_t SHAPE_DEPTH = '{256, 256, 256};
  localparam gfh_ram_pkg::shape_list_t SHAPE_WIDTH = '{256, 128, 64};
  localparam gfh_ram_pkg::shape_list_t SHAPE_AREA = '{2793, 1404, 702};  // square micrometres
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // BEHAVIOURAL MODEL
  if (!USE_MACROS) begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) mem[i_addr] <= i_wdata;
        else rdata_r <= mem[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end

`ifdef GFH_ASAP7_MACROS
  // ASAP7 MACROS
  if (USE_MACROS) begin : g_macro
    localparam int unsigned SHAPE = gfh_ram_pkg::pick_shape(
        DEPTH, WIDTH, SHAPE_DEPTH, SHAPE_WIDTH, SHAPE_AREA
    );
    localparam int unsigned TILE_DEPTH = SHAPE_DEPTH[SHAPE];
    localparam int unsigned TILE_WIDTH = SHAPE_WIDTH[SHAPE];
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_ADDR_W = TILE_ADDR_W + ROW_W;

    logic [    FULL_ADDR_W-1:0] addr;
    logic [    TILE_ADDR_W-1:0] tile_addr;
    logic [          ROW_W-1:0] row;
    logic [COLS*TILE_WIDTH-1:0] wdata;
    logic [COLS*TILE_WIDTH-1:0] tile_rdata [ROWS];
    logic                       read;
    logic                       rd_valid_r;
    logic [          ROW_W-1:0] rd_row_r;
    logic [          WIDTH-1:0] rd_word;
    logic [          WIDTH-1:0] hold_r;

    // ADDRESS SPLIT
    assign addr      = FULL_ADDR_W'(i_addr);
    assign tile_addr = addr[TILE_ADDR_W-1:0];
    assign row       = (ROWS > 1) ? addr[FULL_ADDR_W-1:TILE_ADDR_W] : '0;
    assign wdata     = (COLS * TILE_WIDTH)'(i_wdata);
    assign read      = i_en && !i_we;

    // TILES
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic enable;
      assign enable = i_en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rd;
        assign tile_wdata = wdata[c*TILE_WIDTH+:TILE_WIDTH];
        assign tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rd;

        if (SHAPE == 0) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (enable),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rd)
          );
        end else if (SHAPE == 1) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (i_clk),
              .ce_in  (enable),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rd)
          );
        end else begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (i_clk),
              .ce_in  (enable),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rd)
          );
        end
      end
    end

    // READ DATA
    // A macro output is only defined in the cycle after a read, so the word is held in flops
    // until the next read, as the behavioural model holds it.
    always_ff @(posedge i_clk) begin
      rd_valid_r <= read;
      if (read) rd_row_r <= row;
      if (rd_valid_r) hold_r <= rd_word;
    end

    assign rd_word = tile_rdata[rd_row_r][WIDTH-1:0];
    assign o_rdata = rd_valid_r ? rd_word : hold_r;
  end
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  // The wrapper has no reset, so the checks start after the first edge, when the
  // caller's reset has cleared its random power-up state.
  logic armed;
  initial armed = 1'b0;
  always @(posedge i_clk) armed <= 1'b1;

  a_addr_range :
  assert property (@(posedge i_clk) armed && i_en |-> (int'(i_addr) < DEPTH))
  else $error("gfh_ram_sp: address %0d past depth %0d", i_addr, DEPTH);
`endif

endmodule
