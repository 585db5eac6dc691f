// Arrival checks of C-plane sections and the queue room of each lane.
module gfh_sect_admit
  import gfh_pkg::*;
  import gfh_sect_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // TIME, WINDOW AND CONFIGURATION
    input logic                          i_locked,
    input logic           [  CYCW_W-1:0] i_open,
    input logic           [  CYCW_W-1:0] i_close,
    input car_cfg_sched_t [NCARRIER-1:0] i_car,
    input logic                          i_cons_valid,
    input slot_idx_t                     i_cons_slot,
    input slot_idx_t                     i_cons_next,

    // RECORDS FROM THE PARSER
    input logic        i_rec_valid,
    input cplane_rec_t i_rec,

    // LANE TOOK ITS HEAD RECORD IN THE CYCLE BEFORE
    input logic [NSTREAM-1:0] i_taken,

    // RECORD AND ITS OUTCOME
    output logic      [NSTREAM-1:0] o_push,
    output sect_rec_t               o_rec,
    output logic                    o_drop,
    output logic                    o_rej_slot,
    output logic                    o_rej_late,
    output logic                    o_rej_range
);

  localparam time_t HALF_PERIOD = time_t'(PERIOD_CYC / 2);
  localparam logic [TIME_W:0] PERIOD_WIDE = PERIOD_CYC;
  localparam int unsigned SYM_SUM_W = SYM_W + 1;
  localparam int unsigned PRB_SUM_W = NPRB_W + 1;
  localparam int unsigned QUEUED_W = $clog2(QUEUE_DEPTH + 1);

  // Fields carried down the pipeline
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    sect_rec_t rec;
    logic locked;
    logic slot_ok;
    logic range_bad;
  } admit_t;

  // STAGE 1: INPUT REGISTER
  logic s1_valid_r;
  cplane_rec_t s1_rec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= i_rec_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_rec_valid) s1_rec_r <= i_rec;
  end

  // STAGE 2: SLOT, CARRIER AND AIR TIME TERMS
  // Air time is slot * 307,200 + sym_offset. The product is split as 2^18 + 2^15 + 2^13 + 2^12.
  // A stream whose layer is off in a configuration sees that configuration with 0 PRBs, so the PRB
  // test rejects it. The gate comes before the slot picks a configuration, which keeps the layer
  // compare off the path through the slot compare.
  car_cfg_sched_t s1_sched;
  car_cfg_t       s1_car;
  admit_t         s1_fields;

  always_comb begin
    s1_sched = i_car[s1_rec_r.stream[STREAM_W-1-:CAR_W]];
    s1_sched.old_cfg.prb = stream_prb(s1_sched.old_cfg, s1_rec_r.stream[LAYER_W-1:0]);
    s1_sched.new_cfg.prb = stream_prb(s1_sched.new_cfg, s1_rec_r.stream[LAYER_W-1:0]);
  end

  assign s1_car = car_cfg_for_slot(s1_sched, s1_rec_r.slot);

  always_comb begin
    s1_fields = '0;
    s1_fields.stream = s1_rec_r.stream;
    s1_fields.rec.slot = s1_rec_r.slot;
    s1_fields.rec.start_sym = s1_rec_r.start_sym;
    s1_fields.rec.section_id = s1_rec_r.section_id;
    s1_fields.rec.start_prb = s1_rec_r.start_prb;
    s1_fields.rec.num_prb = s1_rec_r.num_prb;
    s1_fields.rec.beam_id = s1_rec_r.beam_id;
    s1_fields.locked = i_locked;
    s1_fields.slot_ok = i_cons_valid &&
        ((s1_rec_r.slot == i_cons_slot) || (s1_rec_r.slot == i_cons_next));
  end

  logic                   s2_valid_r;
  admit_t                 s2_fields_r;
  time_t                  s2_arrival_r;
  logic   [   NPRB_W-1:0] s2_car_prb_r;
  logic                   s2_width_bad_r;
  logic   [    SYM_W-1:0] s2_num_sym_r;
  logic   [PRB_SUM_W-1:0] s2_prb_sum_r;
  logic   [SYM_SUM_W-1:0] s2_sym_sum_r;
  time_t                  s2_air_hi_r;
  time_t                  s2_air_lo_r;
  logic   [         18:0] s2_offset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_valid_r <= 1'b0;
    else s2_valid_r <= s1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_fields_r    <= s1_fields;
      s2_arrival_r   <= s1_rec_r.arrival;
      s2_car_prb_r   <= s1_car.prb;
      s2_width_bad_r <= (s1_rec_r.width != s1_car.width);
      s2_num_sym_r   <= s1_rec_r.num_sym;
      s2_prb_sum_r   <= PRB_SUM_W'(s1_rec_r.start_prb) + PRB_SUM_W'(s1_rec_r.num_prb);
      s2_sym_sum_r   <= SYM_SUM_W'(s1_rec_r.start_sym) + SYM_SUM_W'(s1_rec_r.num_sym);
      s2_air_hi_r    <= (time_t'(s1_rec_r.slot) << 18) + (time_t'(s1_rec_r.slot) << 15);
      s2_air_lo_r    <= (time_t'(s1_rec_r.slot) << 13) + (time_t'(s1_rec_r.slot) << 12);
      s2_offset_r    <= sym_offset(s1_rec_r.start_sym);
    end
  end

  // STAGE 3: RANGE AND SLOT START
  // Empty symbol or PRB ranges are rejected here as RANGE so that a lane never walks them.
  admit_t s2_fields;

  always_comb begin
    s2_fields = s2_fields_r;
    s2_fields.rec.end_prb = PRB_W'(s2_prb_sum_r - PRB_SUM_W'(1));
    s2_fields.rec.end_sym = SYM_W'(s2_sym_sum_r - SYM_SUM_W'(1));
    s2_fields.range_bad = s2_width_bad_r || (s2_fields_r.rec.num_prb == '0) ||
        (s2_num_sym_r == '0) || (s2_sym_sum_r > SYM_SUM_W'(SYM_PER_SLOT)) ||
        (s2_prb_sum_r > PRB_SUM_W'(s2_car_prb_r));
  end

  logic          s3_valid_r;
  admit_t        s3_fields_r;
  time_t         s3_arrival_r;
  time_t         s3_slot_start_r;
  logic   [18:0] s3_offset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s3_valid_r <= 1'b0;
    else s3_valid_r <= s2_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_fields_r     <= s2_fields;
      s3_arrival_r    <= s2_arrival_r;
      s3_slot_start_r <= s2_air_hi_r + s2_air_lo_r;
      s3_offset_r     <= s2_offset_r;
    end
  end

  // STAGE 4: AIR TIME OF THE FIRST SYMBOL
  // The sum stays below the period for every slot index, so no reduction is needed.
  logic   s4_valid_r;
  admit_t s4_fields_r;
  time_t  s4_arrival_r;
  time_t  s4_air_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s4_valid_r <= 1'b0;
    else s4_valid_r <= s3_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_fields_r  <= s3_fields_r;
      s4_arrival_r <= s3_arrival_r;
      s4_air_r    <= s3_slot_start_r + time_t'(s3_offset_r);
    end
  end

  // STAGE 5: LEAD OF THE ARRIVAL
  // The lead is formed both as it is and with the period added, so stage 6 only picks one.
  logic              s5_valid_r;
  admit_t            s5_fields_r;
  logic   [TIME_W:0] s5_lead_raw_r;
  time_t             s5_lead_wrap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s5_valid_r <= 1'b0;
    else s5_valid_r <= s4_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      s5_fields_r    <= s4_fields_r;
      s5_lead_raw_r  <= {1'b0, s4_air_r} - {1'b0, s4_arrival_r};
      s5_lead_wrap_r <= s4_air_r + time_t'(PERIOD_CYC) - s4_arrival_r;
    end
  end

  // STAGE 6: LEAD MODULO THE PERIOD AND WINDOW TESTS
  // The window is compared here, a cycle ahead of the decision. The table passes i_open and i_close
  // straight from the configuration, so each compare still sees the window of the decision cycle.
  time_t  lead;
  logic   s6_valid_r;
  admit_t s6_fields_r;
  logic   s6_after_air_r;
  logic   s6_below_close_r;
  logic   s6_above_open_r;

  assign lead = s5_lead_raw_r[TIME_W] ? s5_lead_wrap_r : time_t'(s5_lead_raw_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s6_valid_r <= 1'b0;
    else s6_valid_r <= s5_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (s5_valid_r) begin
      s6_fields_r      <= s5_fields_r;
      s6_after_air_r   <= (lead >= HALF_PERIOD);
      s6_below_close_r <= (lead < time_t'(i_close));
      s6_above_open_r  <= (lead > time_t'(i_open));
    end
  end

  // STAGE 7: DECISION
  // A lead in the upper half period is an arrival after air time. Before lock every window is
  // closed, and the record counts as one outside its slots.
  logic late;
  logic early;
  logic rej_slot;
  logic rej_late;
  logic rej_range;

  assign late  = s6_after_air_r || s6_below_close_r;
  assign early = !s6_after_air_r && s6_above_open_r;

  always_comb begin
    rej_slot  = 1'b0;
    rej_late  = 1'b0;
    rej_range = 1'b0;
    if (!s6_fields_r.locked || !s6_fields_r.slot_ok) rej_slot = 1'b1;
    else if (late) rej_late = 1'b1;
    else if (early) rej_slot = 1'b1;
    else if (s6_fields_r.range_bad) rej_range = 1'b1;
  end

  // QUEUE ROOM
  // Each lane's records are counted here from the push decision until the lane reports the take,
  // one cycle after it, so the push needs no combinational path from a lane. A take reported in
  // the decision cycle frees its entry at once, which gives the same room as the queue's own count.
  // The count and its flags, at depth and one below, take the push and take of the cycle before
  // from registers, so the push decision ends at flops. The full test of this cycle is the flag
  // that those registered steps pick.
  logic [NSTREAM-1:0][QUEUED_W-1:0] queued_r;  // without the steps of the cycle before
  logic [NSTREAM-1:0]               full_r;  // queued_r at QUEUE_DEPTH
  logic [NSTREAM-1:0]               near_full_r;  // queued_r at QUEUE_DEPTH - 1
  logic [NSTREAM-1:0]               taken_r;
  logic [NSTREAM-1:0]               full;
  logic [NSTREAM-1:0]               near_full;
  logic [NSTREAM-1:0]               room;
  logic [NSTREAM-1:0]               arrive;
  logic [NSTREAM-1:0]               push;
  logic                             drop;
  logic                             reject;

  // Flags of this cycle's count. o_push holds the push of the cycle before, and a take leaves the
  // count below the depth.
  always_comb begin
    for (int s = 0; s < NSTREAM; s++) begin
      full[s]      = full_r[s];
      near_full[s] = near_full_r[s];
      if (o_push[s] && !taken_r[s]) begin
        full[s]      = near_full_r[s];
        near_full[s] = (queued_r[s] == QUEUED_W'(QUEUE_DEPTH - 2));
      end else if (!o_push[s] && taken_r[s]) begin
        full[s]      = 1'b0;
        near_full[s] = full_r[s];
      end
    end
  end

  assign reject = rej_slot || rej_late || rej_range;

  always_comb begin
    for (int s = 0; s < NSTREAM; s++) begin
      room[s]   = !full[s] || i_taken[s];
      arrive[s] = s6_valid_r && (s6_fields_r.stream == STREAM_W'(s));
      push[s]   = arrive[s] && room[s] && !reject;
    end
  end

  assign drop = |(arrive & ~room);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r    <= '0;
      full_r      <= '0;
      near_full_r <= '0;
      taken_r     <= '0;
    end else begin
      for (int s = 0; s < NSTREAM; s++) begin
        queued_r[s] <= queued_r[s] + QUEUED_W'(o_push[s]) - QUEUED_W'(taken_r[s]);
      end
      full_r      <= full;
      near_full_r <= near_full;
      taken_r     <= i_taken;
    end
  end

  // OUTCOME REGISTERS
  // A record that finds its queue full is dropped whatever its other checks say.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_push      <= '0;
      o_drop      <= 1'b0;
      o_rej_slot  <= 1'b0;
      o_rej_late  <= 1'b0;
      o_rej_range <= 1'b0;
    end else begin
      o_push      <= push;
      o_drop      <= drop;
      o_rej_slot  <= s6_valid_r && !drop && rej_slot;
      o_rej_late  <= s6_valid_r && !drop && rej_late;
      o_rej_range <= s6_valid_r && !drop && rej_range;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s6_valid_r) o_rec <= s6_fields_r.rec;
  end

  // UNUSED FIELDS
  logic unused_car;

  assign unused_car = ^s1_car.layers;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_drop, |o_push, o_rej_slot, o_rej_late, o_rej_range}
  ))
  else $error("gfh_sect_admit: more than one outcome for a record");
  a_push_one_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_push))
  else $error("gfh_sect_admit: record pushed into two lanes");
  a_every_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_valid |-> ##7 (o_drop || (|o_push) ||
      o_rej_slot || o_rej_late || o_rej_range))
  else $error("gfh_sect_admit: record lost in the pipeline");
  for (genvar s = 0; s < NSTREAM; s++) begin : g_queued_check
    logic [QUEUED_W-1:0] queued_now;

    assign queued_now = queued_r[s] + QUEUED_W'(o_push[s]) - QUEUED_W'(taken_r[s]);

    a_queued_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) queued_now <= QUEUED_W'(QUEUE_DEPTH))
    else $error("gfh_sect_admit: lane %0d counts %0d records", s, queued_now);
    a_taken_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_taken[s] |-> (queued_now != '0))
    else $error("gfh_sect_admit: lane %0d took a record that was never pushed", s);
    a_full_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (full_r[s] == (queued_r[s] == QUEUED_W'(QUEUE_DEPTH))) &&
        (full[s] == (queued_now == QUEUED_W'(QUEUE_DEPTH))))
    else $error("gfh_sect_admit: full flag of lane %0d disagrees with its count", s);
    a_near_full_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (near_full_r[s] == (queued_r[s] == QUEUED_W'(QUEUE_DEPTH - 1))) &&
        (near_full[s] == (queued_now == QUEUED_W'(QUEUE_DEPTH - 1))))
    else $error("gfh_sect_admit: near-full flag of lane %0d disagrees with its count", s);
  end

  // Lead and window of the decision cycle, formed as before the window tests moved to stage 6
  time_t              check_lead_r;
  logic  [CYCW_W-1:0] check_open_r;
  logic  [CYCW_W-1:0] check_close_r;

  always_ff @(posedge i_clk) begin
    check_open_r  <= i_open;
    check_close_r <= i_close;
    if (s5_valid_r) begin
      check_lead_r <= s5_lead_raw_r[TIME_W] ? time_t'(s5_lead_raw_r + PERIOD_WIDE) :
          time_t'(s5_lead_raw_r);
    end
  end

  a_window_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s6_valid_r |->
      (s6_after_air_r == (check_lead_r >= HALF_PERIOD)) &&
      (s6_below_close_r == (check_lead_r < time_t'(check_close_r))) &&
      (s6_above_open_r == (check_lead_r > time_t'(check_open_r))))
  else $error("gfh_sect_admit: window flags disagree with the lead of the decision cycle");

  a_pass_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|o_push) |-> (o_rec.start_prb <= o_rec.end_prb) && (o_rec.start_sym <= o_rec.end_sym) &&
      (int'(o_rec.end_prb) < NPRB_MAX) && (int'(o_rec.end_sym) < SYM_PER_SLOT))
  else $error("gfh_sect_admit: passed record with a bad range");
`endif

endmodule
