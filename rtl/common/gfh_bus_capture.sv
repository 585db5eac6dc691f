// Bus capture wrapper for a quasi-static bus sampled while it is known to be stable.
module gfh_bus_capture #(
    parameter int unsigned WIDTH = 96
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_capture,
    input  logic [WIDTH-1:0] i_bus,
    output logic [WIDTH-1:0] o_bus
);

  // The source bus is asynchronous and is constrained with a timing exception, because
  // i_capture is raised only inside the window in which the bus holds still.
  logic [WIDTH-1:0] bus_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bus_r <= '0;
    else if (i_capture) bus_r <= i_bus;
  end

  assign o_bus = bus_r;

endmodule
