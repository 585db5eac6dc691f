// Reception window test of DL U-plane words, with the air time taken from the symbol index.
module gfh_jb_window
  import gfh_pkg::*;
#(
    parameter int unsigned NPRB_MAX = gfh_pkg::NPRB_MAX
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_advance,

    // WINDOW
    input logic              i_locked,
    input logic [CYCW_W-1:0] i_open,
    input logic [CYCW_W-1:0] i_close,

    // WORDS
    input  logic                     i_valid,
    input  dl_uword_t                i_word,
    output logic                     o_valid,
    output dl_uword_t                o_word,
    output logic                     o_late,
    output logic                     o_early,
    output logic      [NPRB_MAX-1:0] o_prb_bit  // one-hot PRB of o_word
);

  localparam int unsigned PROD_W = SYMIDX_W + 17;
  localparam time_t HALF_PERIOD = time_t'(PERIOD_CYC / 2);
  localparam logic [TIME_W:0] PERIOD_WIDE = PERIOD_CYC;

  // Every stage holds while the decision stage waits.

  // STAGE 0: INPUT
  logic      s0_valid_r;
  dl_uword_t s0_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s0_valid_r <= 1'b0;
    else if (i_advance) s0_valid_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_advance && i_valid) s0_word_r <= i_word;
  end

  // STAGE 1: SLOT PRODUCT TERMS
  // The slot is floor(m / 14) = (m * 74,899) >> 20, exact for every symbol index below 71,680.
  // 74,899 = 2^16 + 2^13 + 2^10 + 2^7 + 2^4 + 2^1 + 2^0.
  logic      [PROD_W-1:0] m_wide;
  logic                   s1_valid_r;
  dl_uword_t              s1_word_r;
  logic      [PROD_W-1:0] s1_prod_hi_r;
  logic      [PROD_W-1:0] s1_prod_lo_r;
  time_t                  s1_arrival_neg_r;  // P - arrival

  assign m_wide = PROD_W'(s0_word_r.sym_idx);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else if (i_advance) s1_valid_r <= s0_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (i_advance && s0_valid_r) begin
      s1_word_r        <= s0_word_r;
      s1_prod_hi_r     <= (m_wide << 16) + (m_wide << 13) + (m_wide << 10) + (m_wide << 7);
      s1_prod_lo_r     <= (m_wide << 4) + (m_wide << 1) + m_wide;
      s1_arrival_neg_r <= time_t'(PERIOD_WIDE - {1'b0, s0_word_r.arrival});
    end
  end

  // STAGE 2: SLOT
  logic                   s2_valid_r;
  dl_uword_t              s2_word_r;
  slot_idx_t              s2_slot_r;
  time_t                  s2_arrival_neg_r;
  logic      [PROD_W-1:0] prod;

  assign prod = s1_prod_hi_r + s1_prod_lo_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_valid_r <= 1'b0;
    else if (i_advance) s2_valid_r <= s1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (i_advance && s1_valid_r) begin
      s2_word_r        <= s1_word_r;
      s2_slot_r        <= prod[20+:SLOT_W];
      s2_arrival_neg_r <= s1_arrival_neg_r;
    end
  end

  // STAGE 3: SYMBOL IN SLOT AND AIR TIME TERMS
  // m - 14 * slot fits in four bits, and 14 * slot is 16 * slot - 2 * slot, so only the low
  // bits of m and 2 * slot take part.
  logic      [SYM_W-1:0] sym_in_slot;
  logic                  s3_valid_r;
  dl_uword_t             s3_word_r;
  time_t                 s3_arrival_neg_r;
  time_t                 s3_air_hi_r;
  time_t                 s3_air_lo_r;
  logic      [     18:0] s3_offset_r;

  assign sym_in_slot = s2_word_r.sym_idx[SYM_W-1:0] + {s2_slot_r[SYM_W-2:0], 1'b0};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s3_valid_r <= 1'b0;
    else if (i_advance) s3_valid_r <= s2_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (i_advance && s2_valid_r) begin
      s3_word_r        <= s2_word_r;
      s3_arrival_neg_r <= s2_arrival_neg_r;
      s3_air_hi_r      <= (time_t'(s2_slot_r) << 18) + (time_t'(s2_slot_r) << 15);
      s3_air_lo_r      <= (time_t'(s2_slot_r) << 13) + (time_t'(s2_slot_r) << 12);
      s3_offset_r      <= sym_offset(sym_in_slot);
    end
  end

  // STAGE 4: SLOT START
  logic             s4_valid_r;
  dl_uword_t        s4_word_r;
  time_t            s4_arrival_neg_r;
  time_t            s4_slot_start_r;
  logic      [18:0] s4_offset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s4_valid_r <= 1'b0;
    else if (i_advance) s4_valid_r <= s3_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (i_advance && s3_valid_r) begin
      s4_word_r        <= s3_word_r;
      s4_arrival_neg_r <= s3_arrival_neg_r;
      s4_slot_start_r  <= s3_air_hi_r + s3_air_lo_r;
      s4_offset_r      <= s3_offset_r;
    end
  end

  // STAGE 5: AIR TIME
  logic      s5_valid_r;
  dl_uword_t s5_word_r;
  time_t     s5_arrival_neg_r;
  time_t     s5_air_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s5_valid_r <= 1'b0;
    else if (i_advance) s5_valid_r <= s4_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (i_advance && s4_valid_r) begin
      s5_word_r        <= s4_word_r;
      s5_arrival_neg_r <= s4_arrival_neg_r;
      s5_air_r         <= s4_slot_start_r + time_t'(s4_offset_r);
    end
  end

  // STAGE 6: LEAD MODULO THE PERIOD
  logic      [TIME_W:0] lead_direct;
  time_t                lead_wrapped;
  logic                 s6_valid_r;
  dl_uword_t            s6_word_r;
  time_t                s6_lead_r;

  assign lead_direct  = {1'b0, s5_air_r} - {1'b0, s5_word_r.arrival};
  assign lead_wrapped = s5_air_r + s5_arrival_neg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s6_valid_r <= 1'b0;
    else if (i_advance) s6_valid_r <= s5_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (i_advance && s5_valid_r) begin
      s6_word_r <= s5_word_r;
      s6_lead_r <= lead_direct[TIME_W] ? lead_wrapped : time_t'(lead_direct);
    end
  end

  // STAGE 7: VERDICT
  // A lead in the upper half period is an arrival after air time. Before lock every window is
  // closed and a word counts as early.
  logic after_air;
  logic early;

  assign after_air = (s6_lead_r >= HALF_PERIOD);
  assign early = !i_locked || (!after_air && (s6_lead_r > time_t'(i_open)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_valid <= 1'b0;
    else if (i_advance) o_valid <= s6_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (i_advance && s6_valid_r) begin
      o_word    <= s6_word_r;
      o_prb_bit <= NPRB_MAX'(1) << s6_word_r.prb;
      o_early   <= early;
      o_late  <= !early && (after_air || (s6_lead_r < time_t'(i_close)));
    end
  end

  // UNUSED BITS
  logic unused_prod;

  assign unused_prod = ^{prod[PROD_W-1:20+SLOT_W], prod[19:0]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_sym_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_advance |-> (int'(
      i_word.sym_idx) < SYM_PER_PERIOD))
  else $error("gfh_jb_window: symbol index %0d past the period", i_word.sym_idx);
  a_slot_of_sym :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> (int'(s2_slot_r) ==
      int'(s2_word_r.sym_idx) / SYM_PER_SLOT) && (int'(sym_in_slot) == int'(s2_word_r.sym_idx) %
      SYM_PER_SLOT))
  else $error("gfh_jb_window: slot and symbol of index %0d wrong", s2_word_r.sym_idx);
`endif

endmodule
