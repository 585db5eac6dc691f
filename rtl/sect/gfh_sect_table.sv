// Section table of one direction, eight stream lanes behind one set of arrival checks.
module gfh_sect_table
  import gfh_pkg::*;
  import gfh_sect_pkg::*;
#(
    parameter bit UL = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // TIME AND CONFIGURATION
    input tb_state_t                     i_tb,
    input cfg_t                          i_cfg,
    input car_cfg_sched_t [NCARRIER-1:0] i_car,
    input logic           [NCARRIER-1:0] i_car_load, // i_car changes at the next edge

    // C-PLANE RECORDS
    input logic        i_rec_valid,
    input cplane_rec_t i_rec,

    // CONSUMER SLOT AND PLAY-OUT HEAD
    input  logic                    i_cons_valid,
    input  slot_idx_t               i_cons_slot,
    input  logic      [  SYM_W-1:0] i_open_sym,
    input  logic                    i_hold,
    output logic      [NSTREAM-1:0] o_busy,

    // MAP LOOKUP
    input  logic                     i_lk_req,
    input  logic        [ CAR_W-1:0] i_lk_carrier,
    input  slot_idx_t                i_lk_slot,
    input  logic        [ SYM_W-1:0] i_lk_sym,
    input  logic        [ PRB_W-1:0] i_lk_prb,
    output sect_entry_t [NLAYER-1:0] o_lk_entry,

    // ALLOCATED PRB COUNTS
    input  logic                               i_ls_req,
    input  logic      [ CAR_W-1:0]             i_ls_carrier,
    input  slot_idx_t                          i_ls_slot,
    input  logic      [ SYM_W-1:0]             i_ls_sym,
    output logic      [NLAYER-1:0][NPRB_W-1:0] o_ls_alloc,

    // UL SECTION LIST
    input  logic                     i_list_req,
    input  logic      [STREAM_W-1:0] i_list_stream,
    input  slot_idx_t                i_list_slot,
    input  logic      [   SYM_W-1:0] i_list_sym,
    input  logic      [         5:0] i_list_idx,
    output ul_sect_t                 o_list_sect,
    output logic      [         6:0] o_list_count,
    input  logic                     i_list_hold,

    // EVENTS
    output cnt_inc_t             o_cnt_inc,
    output logic     [IRQ_W-1:0] o_irq_evt
);

  localparam int unsigned C_REJ_SLOT = UL ? C_UL_REJ_SLOT : C_DL_REJ_SLOT;
  localparam int unsigned C_REJ_LATE = UL ? C_UL_REJ_LATE : C_DL_REJ_LATE;
  localparam int unsigned C_REJ_OVERLAP = UL ? C_UL_REJ_OVERLAP : C_DL_REJ_OVERLAP;
  localparam int unsigned C_REJ_FULL = UL ? C_UL_REJ_FULL : C_DL_REJ_FULL;
  localparam int unsigned C_REJ_RANGE = UL ? C_UL_REJ_RANGE : C_DL_REJ_RANGE;
  localparam int unsigned C_DROP = UL ? C_UL_CPLANE_DROP : C_CPLANE_DROP;
  localparam int unsigned LANE_CNT_W = $clog2(NSTREAM + 2);

  // Longest list hold after a step, in cycles from the step: the capture start under copy and the
  // four queued behind it, 288 cycles each
  localparam int unsigned LIST_HOLD_MAX = 1440;

  // CONSUMER SLOT AND LOCK
  logic                  locked_r;
  logic                  cons_valid_r;
  slot_idx_t             cons_slot_r;
  slot_idx_t             cons_next_r;
  slot_idx_t             cons_next;
  logic      [SYM_W-1:0] open_sym_r;

  assign cons_next = slot_add(i_cons_slot, slot_idx_t'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r     <= 1'b0;
      cons_valid_r <= 1'b0;
      cons_slot_r  <= '0;
      cons_next_r  <= '0;
      open_sym_r   <= '0;
    end else begin
      locked_r     <= i_tb.locked;
      cons_valid_r <= i_cons_valid;
      cons_slot_r  <= i_cons_slot;
      cons_next_r  <= cons_next;
      open_sym_r   <= i_open_sym;
    end
  end

  // CONFIGURATION OF THE ARRIVAL CHECKS
  // The window goes to the arrival checks unregistered, because they compare it a cycle ahead of
  // the decision that uses it.
  car_cfg_sched_t [NCARRIER-1:0] car_r;
  logic           [  CYCW_W-1:0] window_open;
  logic           [  CYCW_W-1:0] window_close;

  assign window_open  = UL ? i_cfg.ul_open : i_cfg.dl_open;
  assign window_close = UL ? i_cfg.ul_close : i_cfg.dl_close;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) car_r <= '0;
    else car_r <= i_car;
  end

  // STREAM SIZE OF THE CONSUMER SLOT AND THE NEXT
  // Both sizes of every stream and the choice between them are registered beside the consumer slot,
  // so they pair with cons_slot_r and cons_next_r, and a lane sees a flop and one multiplexer. A
  // stream whose layer is off in a configuration gets size 0 there, so the one compare at the queue
  // head covers both the PRB range and the layer. The slot compare of car_cfg_for_slot is made once
  // per carrier on the offset of the consumer slot from eff_slot, and for the next slot against
  // bounds one lower.
  localparam slot_idx_t HALF_SLOTS = slot_idx_t'(SLOT_PER_PERIOD / 2);
  localparam slot_idx_t NEXT_OLD_FIRST = slot_idx_t'(SLOT_PER_PERIOD / 2 - 1);
  localparam slot_idx_t LAST_SLOT = slot_idx_t'(SLOT_PER_PERIOD - 1);

  logic      [ NSTREAM-1:0][NPRB_W-1:0] old_prb_r;
  logic      [ NSTREAM-1:0][NPRB_W-1:0] new_prb_r;
  slot_idx_t [NCARRIER-1:0]             since_eff;
  logic      [NCARRIER-1:0]             cons_old_r;
  logic      [NCARRIER-1:0]             next_old_r;
  logic      [ NSTREAM-1:0][NPRB_W-1:0] cons_prb;
  logic      [ NSTREAM-1:0][NPRB_W-1:0] next_prb;

  always_comb begin
    for (int c = 0; c < NCARRIER; c++) since_eff[c] = slot_sub(i_cons_slot, i_car[c].eff_slot);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      old_prb_r  <= '0;
      new_prb_r  <= '0;
      cons_old_r <= '0;
      next_old_r <= '0;
    end else begin
      for (int s = 0; s < NSTREAM; s++) begin
        old_prb_r[s] <= stream_prb(i_car[s/NLAYER].old_cfg, LAYER_W'(s % NLAYER));
        new_prb_r[s] <= stream_prb(i_car[s/NLAYER].new_cfg, LAYER_W'(s % NLAYER));
      end
      for (int c = 0; c < NCARRIER; c++) begin
        cons_old_r[c] <= i_car[c].pending && (since_eff[c] >= HALF_SLOTS);
        next_old_r[c] <= i_car[c].pending && (since_eff[c] >= NEXT_OLD_FIRST) &&
            (since_eff[c] != LAST_SLOT);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NSTREAM; s++) begin
      cons_prb[s] = cons_old_r[s/NLAYER] ? old_prb_r[s] : new_prb_r[s];
      next_prb[s] = next_old_r[s/NLAYER] ? old_prb_r[s] : new_prb_r[s];
    end
  end

  // CARRIER SCHEDULE CHANGE AND PLAY-OUT HOLD
  // The sizes above follow i_car one cycle late. The lanes of a carrier take no record in the
  // cycle its schedule changes, so no record is tested against a size that a write has just
  // replaced. The CSR flags the change in the cycle before (i_car_load), so the hold is a flop.
  // Every lane has its own copy, so the hold crosses the lane grid before the flop.
  logic [NSTREAM-1:0] lane_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_hold_r <= '0;
    end else begin
      for (int s = 0; s < NSTREAM; s++) lane_hold_r[s] <= i_car_load[s/NLAYER] || i_hold;
    end
  end

  // LIST HOLD
  // The copier flags the capture starts that a flush marked only from the cycle after the flush,
  // so the step and the cycle after it are added here. A buffer that the step retags in N + 1 is
  // then already held.
  logic step_r;
  logic list_hold_nxt;
  logic list_hold_r;

  assign list_hold_nxt = UL && (i_tb.step || step_r || i_list_hold);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r      <= 1'b0;
      list_hold_r <= 1'b0;
    end else begin
      step_r      <= i_tb.step;
      list_hold_r <= list_hold_nxt;
    end
  end

  // Ports answer only for the consumer slot and the next one, judged in the request cycle. A list
  // request in a hold is left to the lane, which knows the held copies.
  function automatic logic in_table(input slot_idx_t slot);
    in_table = i_cons_valid && ((slot == i_cons_slot) || (slot == cons_next));
  endfunction

  // ARRIVAL CHECKS
  logic      [NSTREAM-1:0] lane_taken;
  logic      [NSTREAM-1:0] push;
  sect_rec_t               admit_rec;
  logic                    drop;
  logic                    admit_rej_slot;
  logic                    admit_rej_late;
  logic                    admit_rej_range;

  gfh_sect_admit u_admit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_locked    (locked_r),
      .i_open      (window_open),
      .i_close     (window_close),
      .i_car       (car_r),
      .i_cons_valid(cons_valid_r),
      .i_cons_slot (cons_slot_r),
      .i_cons_next (cons_next_r),
      .i_rec_valid (i_rec_valid),
      .i_rec       (i_rec),
      .i_taken     (lane_taken),
      .o_push      (push),
      .o_rec       (admit_rec),
      .o_drop      (drop),
      .o_rej_slot  (admit_rej_slot),
      .o_rej_late  (admit_rej_late),
      .o_rej_range (admit_rej_range)
  );

  // REQUEST REGISTERS
  logic                  lk1_valid_r;
  logic      [CAR_W-1:0] lk1_carrier_r;
  slot_idx_t             lk1_slot_r;
  logic      [SYM_W-1:0] lk1_sym_r;
  logic      [PRB_W-1:0] lk1_prb_r;
  logic      [CAR_W-1:0] ls1_carrier_r;
  logic      [CAR_W-1:0] ls2_carrier_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lk1_valid_r <= 1'b0;
    else lk1_valid_r <= i_lk_req && in_table(i_lk_slot);
  end

  always_ff @(posedge i_clk) begin
    lk1_carrier_r <= i_lk_carrier;
    lk1_slot_r    <= i_lk_slot;
    lk1_sym_r     <= i_lk_sym;
    lk1_prb_r     <= i_lk_prb;
    ls1_carrier_r <= i_ls_carrier;
    ls2_carrier_r <= ls1_carrier_r;
  end

  // COUNT REQUEST REGISTERS
  // Each lane has its own copy, loaded only for its carrier, as the list requests below.
  logic      [NSTREAM-1:0]            ls1_valid_r;
  slot_idx_t [NSTREAM-1:0]            ls1_slot_r;
  logic      [NSTREAM-1:0][SYM_W-1:0] ls1_sym_r;
  logic                               ls_valid_nxt;

  assign ls_valid_nxt = i_ls_req && in_table(i_ls_slot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ls1_valid_r <= '0;
    end else begin
      for (int s = 0; s < NSTREAM; s++) begin
        ls1_valid_r[s] <= ls_valid_nxt && (i_ls_carrier == CAR_W'(s / NLAYER));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NSTREAM; s++) begin
      if (i_ls_req && (i_ls_carrier == CAR_W'(s / NLAYER))) begin
        ls1_slot_r[s] <= i_ls_slot;
        ls1_sym_r[s]  <= i_ls_sym;
      end
    end
  end

  // LIST REQUEST REGISTERS
  // Each UL lane has its own copy, loaded only for its stream, so no request net fans out to all
  // eight lanes. The table test is made in the request cycle, as for lookups, and registered with
  // the request, so the valid input of a lane comes straight from a flop.
  logic      [NSTREAM-1:0]                 list1_req_r;
  slot_idx_t [NSTREAM-1:0]                 list1_slot_r;
  logic      [NSTREAM-1:0][     SYM_W-1:0] list1_sym_r;
  logic      [NSTREAM-1:0][LIST_IDX_W-1:0] list1_idx_r;
  logic      [NSTREAM-1:0]                 list1_valid_r;
  logic      [NSTREAM-1:0]                 list2_req_r;

  if (UL) begin : g_list_req
    logic list1_valid_nxt;

    assign list1_valid_nxt = i_list_req && (list_hold_nxt || in_table(i_list_slot));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        list1_req_r   <= '0;
        list1_valid_r <= '0;
        list2_req_r   <= '0;
      end else begin
        list1_req_r   <= i_list_req ? NSTREAM'(1) << i_list_stream : '0;
        list1_valid_r <= list1_valid_nxt ? NSTREAM'(1) << i_list_stream : '0;
        list2_req_r   <= list1_req_r;
      end
    end

    always_ff @(posedge i_clk) begin
      for (int s = 0; s < NSTREAM; s++) begin
        if (i_list_req && (i_list_stream == STREAM_W'(s))) begin
          list1_slot_r[s] <= i_list_slot;
          list1_sym_r[s]  <= i_list_sym;
          list1_idx_r[s]  <= i_list_idx;
        end
      end
    end
  end else begin : g_no_list_req
    logic unused_list;

    assign unused_list = ^{i_list_req, i_list_stream, i_list_slot, i_list_sym, i_list_idx,
        list1_req_r};
    assign list1_req_r = '0;
    assign list1_slot_r = '0;
    assign list1_sym_r = '0;
    assign list1_idx_r = '0;
    assign list1_valid_r = '0;
    assign list2_req_r = '0;
  end

  // LANES
  // Lane s serves stream s, so layer l of carrier c is lane c * NLAYER + l.
  logic        [NSTREAM-1:0]                 lane_rej_slot;
  logic        [NSTREAM-1:0]                 lane_rej_late;
  logic        [NSTREAM-1:0]                 lane_rej_late_end;
  logic        [NSTREAM-1:0]                 lane_busy;
  logic        [NSTREAM-1:0]                 lane_full;
  logic        [NSTREAM-1:0]                 lane_rej_range;
  logic        [NSTREAM-1:0]                 lane_rej_overlap;
  logic        [NSTREAM-1:0]                 lane_rej_full;
  sect_entry_t [NSTREAM-1:0]                 lane_lk_entry;
  logic        [NSTREAM-1:0][    NPRB_W-1:0] lane_ls_alloc;
  ul_sect_t    [NSTREAM-1:0]                 lane_list_sect;
  logic        [NSTREAM-1:0][SECT_CNT_W-1:0] lane_list_count;

  for (genvar s = 0; s < NSTREAM; s++) begin : g_lane
    gfh_sect_lane #(
        .UL(UL)
    ) u_lane (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_push        (push[s]),
        .i_push_rec    (admit_rec),
        .o_full        (lane_full[s]),
        .i_cons_valid  (cons_valid_r),
        .i_cons_slot   (cons_slot_r),
        .i_cons_next   (cons_next_r),
        .i_hold        (lane_hold_r[s]),
        .i_cons_prb    (cons_prb[s]),
        .i_next_prb    (next_prb[s]),
        .i_list_hold   (list_hold_r),
        .i_open_sym    (open_sym_r),
        .o_rej_slot    (lane_rej_slot[s]),
        .o_rej_late    (lane_rej_late[s]),
        .o_rej_late_end(lane_rej_late_end[s]),
        .o_rej_range   (lane_rej_range[s]),
        .o_rej_overlap (lane_rej_overlap[s]),
        .o_rej_full    (lane_rej_full[s]),
        .o_busy        (lane_busy[s]),
        .i_lk_valid    (lk1_valid_r && (lk1_carrier_r == CAR_W'(s / NLAYER))),
        .i_lk_slot     (lk1_slot_r),
        .i_lk_sym      (lk1_sym_r),
        .i_lk_prb      (lk1_prb_r),
        .o_lk_entry    (lane_lk_entry[s]),
        .i_ls_valid    (ls1_valid_r[s]),
        .i_ls_slot     (ls1_slot_r[s]),
        .i_ls_sym      (ls1_sym_r[s]),
        .o_ls_alloc    (lane_ls_alloc[s]),
        .i_list_valid  (list1_valid_r[s]),
        .i_list_slot   (list1_slot_r[s]),
        .i_list_sym    (list1_sym_r[s]),
        .i_list_idx    (list1_idx_r[s]),
        .o_list_sect   (lane_list_sect[s]),
        .o_list_count  (lane_list_count[s])
    );
  end

  // TAKES
  // A lane takes its head either to reject it, which shows on a reject output the cycle after, or
  // to start its writer, which shows as the rise of o_busy. A late reject at the end of the check
  // pass follows a start and is no take.
  assign lane_taken = lane_rej_slot | lane_rej_late | lane_rej_range | (lane_busy & ~o_busy);

  // LOOKUP RESULTS
  // Only the lanes of the requested carrier answer, and the others give the empty entry, so the
  // carriers are merged with an OR.
  sect_entry_t [NLAYER-1:0]             lk_entry_nxt;
  logic        [NLAYER-1:0][NPRB_W-1:0] ls_alloc_nxt;
  logic        [NLAYER-1:0][NPRB_W-1:0] ls3_alloc_r;

  always_comb begin
    for (int l = 0; l < NLAYER; l++) begin
      lk_entry_nxt[l] = '0;
      for (int c = 0; c < NCARRIER; c++) lk_entry_nxt[l] |= lane_lk_entry[c*NLAYER+l];
      ls_alloc_nxt[l] = lane_ls_alloc[int'(ls2_carrier_r)*NLAYER+l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lk_entry  <= '0;
      ls3_alloc_r <= '0;
      o_ls_alloc  <= '0;
    end else begin
      o_lk_entry  <= lk_entry_nxt;
      ls3_alloc_r <= ls_alloc_nxt;
      o_ls_alloc  <= ls3_alloc_r;
    end
  end

  // LIST RESULTS
  // The list entry comes from a lane RAM in the cycle it is read, so it is registered beside each
  // lane and only the requested lane loads a nonzero entry. The list mux and the wire to the port
  // then have a cycle of their own. A lane gives count 0 unless it answers, so the counts merge
  // with an OR and are registered once to stay with their entry.
  ul_sect_t [   NSTREAM-1:0] list3_sect_r;
  logic     [SECT_CNT_W-1:0] list3_count_r;

  if (UL) begin : g_list_out
    logic [SECT_CNT_W-1:0] list_count_nxt;

    always_ff @(posedge i_clk) begin
      for (int s = 0; s < NSTREAM; s++) list3_sect_r[s] <= list2_req_r[s] ? lane_list_sect[s] : '0;
    end

    always_comb begin
      list_count_nxt = '0;
      for (int s = 0; s < NSTREAM; s++) list_count_nxt |= lane_list_count[s];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) list3_count_r <= '0;
      else list3_count_r <= list_count_nxt;
    end
  end else begin : g_no_list_out
    logic unused_list_out;

    assign unused_list_out = ^{list2_req_r, lane_list_sect, lane_list_count};
    assign list3_sect_r = '0;
    assign list3_count_r = '0;
  end

  always_comb begin
    o_list_sect = '0;
    for (int s = 0; s < NSTREAM; s++) o_list_sect |= list3_sect_r[s];
  end

  assign o_list_count = list3_count_r;

  // COUNTERS AND INTERRUPT
  logic     [LANE_CNT_W-1:0] rej_slot_sum;
  logic     [LANE_CNT_W-1:0] rej_late_sum;
  logic     [LANE_CNT_W-1:0] rej_range_sum;
  logic     [LANE_CNT_W-1:0] rej_overlap_sum;
  logic     [LANE_CNT_W-1:0] rej_full_sum;
  cnt_inc_t                  cnt_nxt;
  logic                      any_reject;

  always_comb begin
    rej_slot_sum    = LANE_CNT_W'(admit_rej_slot);
    rej_late_sum    = LANE_CNT_W'(admit_rej_late);
    rej_range_sum   = LANE_CNT_W'(admit_rej_range);
    rej_overlap_sum = '0;
    rej_full_sum    = '0;
    for (int s = 0; s < NSTREAM; s++) begin
      rej_slot_sum    = rej_slot_sum + LANE_CNT_W'(lane_rej_slot[s]);
      rej_late_sum    = rej_late_sum + LANE_CNT_W'(lane_rej_late[s] || lane_rej_late_end[s]);
      rej_range_sum   = rej_range_sum + LANE_CNT_W'(lane_rej_range[s]);
      rej_overlap_sum = rej_overlap_sum + LANE_CNT_W'(lane_rej_overlap[s]);
      rej_full_sum    = rej_full_sum + LANE_CNT_W'(lane_rej_full[s]);
    end
    cnt_nxt                = '0;
    cnt_nxt[C_REJ_SLOT]    = CNT_INC_W'(rej_slot_sum);
    cnt_nxt[C_REJ_LATE]    = CNT_INC_W'(rej_late_sum);
    cnt_nxt[C_REJ_RANGE]   = CNT_INC_W'(rej_range_sum);
    cnt_nxt[C_REJ_OVERLAP] = CNT_INC_W'(rej_overlap_sum);
    cnt_nxt[C_REJ_FULL]    = CNT_INC_W'(rej_full_sum);
    cnt_nxt[C_DROP]        = CNT_INC_W'(drop);
  end

  assign any_reject = admit_rej_slot || admit_rej_late || admit_rej_range || (|lane_rej_slot) ||
      (|lane_rej_late) || (|lane_rej_late_end) || (|lane_rej_range) || (|lane_rej_overlap) ||
      (|lane_rej_full);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_busy <= '0;
    else o_busy <= lane_busy;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_inc <= '0;
      o_irq_evt <= '0;
    end else begin
      o_cnt_inc                  <= cnt_nxt;
      o_irq_evt                  <= '0;
      o_irq_evt[IRQ_SECT_REJECT] <= any_reject;
    end
  end

  // UNUSED INPUTS
  logic unused_inputs;

  assign unused_inputs = ^{i_tb.now, i_tb.slot, i_tb.sym, i_tb.sym_start, i_cfg};

  // ASSERTIONS
  if (SECT_LK_LAT != 4 || SECT_LIST_LAT != 3) begin : g_latency_check
    $error("gfh_sect_table: pipeline built for SECT_LK_LAT 4 and SECT_LIST_LAT 3");
  end

`ifndef SYNTHESIS
  for (genvar s = 0; s < NSTREAM; s++) begin : g_push_check
    a_push_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) push[s] |-> !lane_full[s])
    else $error("gfh_sect_table: push into the full record queue of lane %0d", s);
  end

  // Only the lanes of the requested carrier answer a lookup
  for (genvar l = 0; l < NLAYER; l++) begin : g_lookup_check
    a_lookup_one_carrier :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
        {lane_lk_entry[l] != '0, lane_lk_entry[NLAYER+l] != '0}
    ) <= 1)
    else $error("gfh_sect_table: both carriers answer a lookup of layer %0d", l);
  end

  // The CSR flags every change of i_car a cycle ahead
  logic [NCARRIER-1:0] car_moved;

  always_comb begin
    for (int c = 0; c < NCARRIER; c++) car_moved[c] = (i_car[c] != car_r[c]);
  end

  for (genvar s = 0; s < NSTREAM; s++) begin : g_hold_check
    a_hold_on_change :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && car_moved[s/NLAYER] |-> lane_hold_r[s])
    else $error("gfh_sect_table: carrier of lane %0d changed with no hold of the lane", s);
  end

  // In every cycle a lane can take a record, its sizes are those of the schedule in effect
  logic [NSTREAM-1:0][NPRB_W-1:0] cons_prb_now;
  logic [NSTREAM-1:0][NPRB_W-1:0] next_prb_now;

  always_comb begin
    for (int s = 0; s < NSTREAM; s++) begin
      cons_prb_now[s] =
          stream_prb(car_cfg_for_slot(i_car[s/NLAYER], cons_slot_r), LAYER_W'(s % NLAYER));
      next_prb_now[s] =
          stream_prb(car_cfg_for_slot(i_car[s/NLAYER], cons_next_r), LAYER_W'(s % NLAYER));
    end
  end

  // The hold ends within LIST_HOLD_MAX cycles of the last step
  localparam int unsigned SINCE_W = $clog2(LIST_HOLD_MAX + 2);

  logic [SINCE_W-1:0] since_step_r;
  logic               hold_recent;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) since_step_r <= '1;
    else if (i_tb.step) since_step_r <= '0;
    else if (since_step_r != '1) since_step_r <= since_step_r + 1'b1;
  end

  assign hold_recent = (since_step_r <= SINCE_W'(LIST_HOLD_MAX));

  a_hold_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) list_hold_r |-> hold_recent)
  else $error("gfh_sect_table: list hold %0d cycles after the step", since_step_r);

  // The list valid registered in the request cycle equals the table test on the registered request
  for (genvar s = 0; s < NSTREAM; s++) begin : g_list_valid_check
    a_list_valid_registered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) list1_valid_r[s] ==
        (list1_req_r[s] && (list_hold_r || (cons_valid_r &&
        ((list1_slot_r[s] == cons_slot_r) || (list1_slot_r[s] == cons_next_r))))))
    else $error("gfh_sect_table: registered list valid of lane %0d disagrees", s);
  end

  // A list answer shows exactly SECT_LIST_LAT cycles after its request, from one lane at most
  if (UL) begin : g_list_out_check
    a_list_answer_timed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_list_count != '0) || (o_list_sect != '0) |-> $past(
        i_list_req, SECT_LIST_LAT
    ))
    else $error("gfh_sect_table: list answer with no request SECT_LIST_LAT cycles before");

    a_list_one_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(list2_req_r))
    else $error("gfh_sect_table: list entries of two lanes in one cycle");
  end

  for (genvar s = 0; s < NSTREAM; s++) begin : g_size_check
    a_size_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !car_moved[s/NLAYER] |->
        (cons_prb[s] == cons_prb_now[s]) && (next_prb[s] == next_prb_now[s]))
    else $error("gfh_sect_table: lane %0d holds a size that the carrier schedule has replaced", s);
  end
`endif

endmodule
