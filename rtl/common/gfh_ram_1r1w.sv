// Dual-port RAM wrapper, one write and one read port on one clock, one-cycle read latency.
module gfh_ram_1r1w #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // Arrays above the flow's memory limit go to ASAP7 macros when GFH_ASAP7_MACROS is defined.
`ifdef GFH_ASAP7_MACROS
  localparam bit USE_MACROS = (DEPTH * WIDTH > 4096);

  // MACRO SHAPES
  localparam gfh_ram_pkg::shape_list_t SHAPE_DEPTH = '{128, 64, 32};
  localparam gfh_ram_pkg::shape_list_t SHAPE_WIDTH = '{64, 64, 46};
  localparam gfh_ram_pkg::shape_list_t SHAPE_AREA = '{281, 234, 102};  // square micrometres
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // BEHAVIOURAL MODEL
  if (!USE_MACROS) begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) mem[i_waddr] <= i_wdata;
    end

    // A read of the address written in the same cycle returns the old word.
    always_ff @(posedge i_clk) begin
      if (i_re) rdata_r <= mem[i_raddr];
    end

    assign o_rdata = rdata_r;
  end

`ifdef GFH_ASAP7_MACROS
  // ASAP7 MACROS
  // The register files must return the old word on a read of the address being written,
  // which is what the behavioural model does.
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

    logic [    FULL_ADDR_W-1:0] waddr;
    logic [    FULL_ADDR_W-1:0] raddr;
    logic [          ROW_W-1:0] wrow;
    logic [          ROW_W-1:0] rrow;
    logic [COLS*TILE_WIDTH-1:0] wdata;
    logic [COLS*TILE_WIDTH-1:0] tile_rdata [ROWS];
    logic                       rd_valid_r;
    logic [          ROW_W-1:0] rd_row_r;
    logic [          WIDTH-1:0] rd_word;
    logic [          WIDTH-1:0] hold_r;

    // ADDRESS SPLIT
    assign waddr = FULL_ADDR_W'(i_waddr);
    assign raddr = FULL_ADDR_W'(i_raddr);
    assign wrow  = (ROWS > 1) ? waddr[FULL_ADDR_W-1:TILE_ADDR_W] : '0;
    assign rrow  = (ROWS > 1) ? raddr[FULL_ADDR_W-1:TILE_ADDR_W] : '0;
    assign wdata = (COLS * TILE_WIDTH)'(i_wdata);

    // TILES
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic write;
      logic read;
      assign write = i_we && (wrow == ROW_W'(r));
      assign read  = i_re && (rrow == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rd;
        assign tile_wdata = wdata[c*TILE_WIDTH+:TILE_WIDTH];
        assign tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rd;

        if (SHAPE == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (i_clk),
              .wen_in   (write),
              .waddr_in (waddr[TILE_ADDR_W-1:0]),
              .wdata_in (tile_wdata),
              .wmask_in ('1),
              .rclk     (i_clk),
              .ren_in   (read),
              .raddr_in (raddr[TILE_ADDR_W-1:0]),
              .rdata_out(tile_rd)
          );
        end else if (SHAPE == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (i_clk),
              .wen_in   (write),
              .waddr_in (waddr[TILE_ADDR_W-1:0]),
              .wdata_in (tile_wdata),
              .wmask_in ('1),
              .rclk     (i_clk),
              .ren_in   (read),
              .raddr_in (raddr[TILE_ADDR_W-1:0]),
              .rdata_out(tile_rd)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (i_clk),
              .wen_in   (write),
              .waddr_in (waddr[TILE_ADDR_W-1:0]),
              .wdata_in (tile_wdata),
              .wmask_in ('1),
              .rclk     (i_clk),
              .ren_in   (read),
              .raddr_in (raddr[TILE_ADDR_W-1:0]),
              .rdata_out(tile_rd)
          );
        end
      end
    end

    // READ DATA
    // A macro output is only defined in the cycle after a read, so the word is held in flops
    // until the next read, as the behavioural model holds it.
    always_ff @(posedge i_clk) begin
      rd_valid_r <= i_re;
      if (i_re) rd_row_r <= rrow;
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

  a_waddr_range :
  assert property (@(posedge i_clk) armed && i_we |-> (int'(i_waddr) < DEPTH))
  else $error("gfh_ram_1r1w: write address %0d past depth %0d", i_waddr, DEPTH);
  a_raddr_range :
  assert property (@(posedge i_clk) armed && i_re |-> (int'(i_raddr) < DEPTH))
  else $error("gfh_ram_1r1w: read address %0d past depth %0d", i_raddr, DEPTH);
`endif

endmodule
