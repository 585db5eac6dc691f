// Splits a symbol index into frame, subframe, slot and symbol with subtract-compare stages.
module gfh_egr_sym_split
  import gfh_pkg::*;
  import gfh_egr_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_valid,
    input logic     [TAG_W-1:0] i_tag,
    input sym_idx_t             i_sym_idx,

    output logic                  o_valid,
    output logic [     TAG_W-1:0] o_tag,
    output logic [   FRAME_W-1:0] o_frame,
    output logic [SUBFRAME_W-1:0] o_subframe,
    output logic                  o_slot,
    output logic [     SYM_W-1:0] o_sym
);

  localparam int unsigned SYM_PER_FRAME = SYM_PER_SLOT * SLOT_PER_FRAME;  // 280
  localparam int unsigned SYM_PER_4_SLOTS = 4 * SYM_PER_SLOT;  // 56
  localparam int unsigned FRAME_STEPS = FRAME_W / 2;
  localparam int unsigned NSTAGE = FRAME_STEPS + 2;
  localparam int unsigned SLOT_IN_FRAME_W = 5;  // 0 to 19
  localparam int unsigned RADIX_MAX = 5;

  // Largest m below radix with m * divisor <= rem, and rem - m * divisor
  function automatic logic [SYMIDX_W+2:0] digit_step(
      input logic [SYMIDX_W-1:0] rem, input int unsigned divisor, input int unsigned radix);
    logic [2:0] digit;
    logic [SYMIDX_W-1:0] rest;
    digit = '0;
    rest  = rem;
    for (int m = 1; m < RADIX_MAX; m++) begin
      if (m < radix && rem >= SYMIDX_W'(m * divisor)) begin
        digit = 3'(m);
        rest  = rem - SYMIDX_W'(m * divisor);
      end
    end
    digit_step = {digit, rest};
  endfunction

  // PIPELINE REGISTERS
  logic [NSTAGE-1:0]                      valid_r;
  logic [NSTAGE-1:0][          TAG_W-1:0] tag_r;
  logic [NSTAGE-1:0][       SYMIDX_W-1:0] rem_r;
  logic [NSTAGE-1:0][        FRAME_W-1:0] frame_r;
  logic [NSTAGE-1:0][SLOT_IN_FRAME_W-1:0] slot_r;

  logic [NSTAGE-1:0][       SYMIDX_W+2:0] step;
  logic [NSTAGE-1:0][                2:0] digit;

  // STEP LOGIC
  // Stages 0 to 3 take two frame bits each. Stage 4 counts groups of four slots inside the frame
  // and stage 5 the slots left, which leaves the symbol as the remainder.
  always_comb begin
    step[0] = digit_step(i_sym_idx, SYM_PER_FRAME << (2 * (FRAME_STEPS - 1)), 4);
    for (int s = 1; s < FRAME_STEPS; s++) begin
      step[s] = digit_step(rem_r[s-1], SYM_PER_FRAME << (2 * (FRAME_STEPS - 1 - s)), 4);
    end
    step[FRAME_STEPS]   = digit_step(rem_r[FRAME_STEPS-1], SYM_PER_4_SLOTS, 5);
    step[FRAME_STEPS+1] = digit_step(rem_r[FRAME_STEPS], SYM_PER_SLOT, 4);
    for (int s = 0; s < NSTAGE; s++) digit[s] = step[s][SYMIDX_W+2:SYMIDX_W];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[NSTAGE-2:0], i_valid};
  end

  always_ff @(posedge i_clk) begin
    tag_r[0]   <= i_tag;
    rem_r[0]   <= step[0][SYMIDX_W-1:0];
    frame_r[0] <= FRAME_W'(digit[0]);
    slot_r[0]  <= '0;
    for (int s = 1; s < NSTAGE; s++) begin
      tag_r[s] <= tag_r[s-1];
      rem_r[s] <= step[s][SYMIDX_W-1:0];
      if (s < FRAME_STEPS) begin
        frame_r[s] <= {frame_r[s-1][FRAME_W-3:0], digit[s][1:0]};
        slot_r[s]  <= '0;
      end else if (s == FRAME_STEPS) begin
        frame_r[s] <= frame_r[s-1];
        slot_r[s]  <= SLOT_IN_FRAME_W'(4 * digit[s]);
      end else begin
        frame_r[s] <= frame_r[s-1];
        slot_r[s]  <= slot_r[s-1] | SLOT_IN_FRAME_W'(digit[s]);
      end
    end
  end

  // OUTPUT
  assign o_valid    = valid_r[NSTAGE-1];
  assign o_tag      = tag_r[NSTAGE-1];
  assign o_frame    = frame_r[NSTAGE-1];
  assign o_subframe = SUBFRAME_W'(slot_r[NSTAGE-1][SLOT_IN_FRAME_W-1:1]);
  assign o_slot     = slot_r[NSTAGE-1][0];
  assign o_sym      = SYM_W'(rem_r[NSTAGE-1]);

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NSTAGE == SPLIT_LAT)
    else $error("gfh_egr_sym_split: %0d stages against SPLIT_LAT %0d", NSTAGE, SPLIT_LAT);
  end

  a_sym_idx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (int'(i_sym_idx) < SYM_PER_PERIOD))
  else $error("gfh_egr_sym_split: symbol index %0d past the period", i_sym_idx);

  a_out_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (int'(o_subframe) < SUBFRAME_PER_FRAME) && (int'(o_sym) < SYM_PER_SLOT));
`endif

endmodule
