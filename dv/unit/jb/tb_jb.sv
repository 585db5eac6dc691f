module tb_jb;
  import gfh_pkg::*;
  import gfh_model_pkg::*;

  localparam int unsigned TIMEOUT_CYC = 3000000;
  localparam int unsigned DL_OPEN_NS = 125000;
  localparam int unsigned DL_CLOSE_NS = 40000;
  localparam int unsigned DL_PLAYOUT_NS = 30000;
  localparam int unsigned FIRST_HEAD = 71677;  // ring spans the symbol-index wrap
  localparam int unsigned READ_SPACING = 8;

  // Release and rebase come from play-out long before the next access to the ring, so the
  // testbench leaves the buffer this many cycles to clear bitmaps before it writes or reads again.
  localparam int unsigned SETTLE_CYC = 300;

  typedef enum int {
    ARR_INSIDE,
    ARR_AT_OPEN,
    ARR_AT_CLOSE,
    ARR_BEFORE_OPEN,
    ARR_AFTER_CLOSE,
    ARR_FAR
  } arrival_e;

  typedef struct {
    int stream;
    int sym;
    int prb;
    int arrival;
    int unsigned re[M_PRB_RE];
  } job_t;

  typedef struct {
    longint due;
    int carrier;
    int prb;
    int word;
    int sym;
    bit exact;
  } read_t;

  logic clk = 1'b0;
  logic rst_n;
  tb_state_t tbs;
  cfg_t cfg;
  logic wr_valid;
  dl_uword_t wr;
  logic wr_ready;
  logic head_valid;
  sym_idx_t head_sym;
  logic jb_release;
  logic rebase;
  sym_idx_t rebase_sym;
  logic rd_req;
  logic [CAR_W-1:0] rd_carrier;
  logic [PRB_W-1:0] rd_prb;
  logic [1:0] rd_word;
  logic [NLAYER-1:0][BEAT_W-1:0] rd_data;
  logic [NLAYER-1:0] rd_vbit;
  cnt_inc_t cnt_inc;

  longint cycle = 0;
  longint last_read[NCARRIER] = '{default: -100};
  read_t reads[$];
  longint unsigned count_seen[NCNT];
  int unlocked_drops[NSTREAM];
  int errors = 0;
  int seed = 1;
  bit verbose;
  int full_reads = 0;
  int valid_reads = 0;
  int prbs_sent = 0;
  int ready_low_cycles = 0;
  string first_error = "";
  bit writer_done;
  bit abort;
  int head_model;

  always #1 clk = ~clk;

  gfh_dl_jb dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_tb        (tbs),
      .i_cfg       (cfg),
      .i_wr_valid  (wr_valid),
      .i_wr        (wr),
      .o_wr_ready  (wr_ready),
      .o_head_valid(head_valid),
      .o_head_sym  (head_sym),
      .i_release   (jb_release),
      .i_rebase    (rebase),
      .i_rebase_sym(rebase_sym),
      .i_rd_req    (rd_req),
      .i_rd_carrier(rd_carrier),
      .i_rd_prb    (rd_prb),
      .i_rd_word   (rd_word),
      .o_rd_data   (rd_data),
      .o_rd_vbit   (rd_vbit),
      .o_cnt_inc   (cnt_inc)
  );

  // ERRORS
  function automatic void error(string text);
    errors++;
    if (first_error == "") first_error = text;
    if (errors <= 10) $display("jb error at cycle %0d: %s", cycle, text);
  endfunction

  task automatic fail_now(string reason);
    $display("FAIL jb: %s", reason);
    $fatal(1);
  endtask

  // TIME BASE
  always @(posedge clk) begin
    cycle <= cycle + 1;
    tbs.now <= time_t'(gfh_dpi_time_add(int'(tbs.now), 1));
    tbs.slot <= slot_idx_t'(int'(tbs.now) / SLOT_CYC);
    if (cycle > TIMEOUT_CYC) fail_now("timeout");
  end

  // COUNTERS
  always @(posedge clk) begin
    if (rst_n) for (int i = 0; i < NCNT; i++) count_seen[i] += longint'(cnt_inc[i]);
  end

  // WRITE PORT IN RESET
  logic rst_n_seen = 1'b1;

  always @(posedge clk) begin
    rst_n_seen <= rst_n;
    if (!rst_n && !rst_n_seen && wr_ready) error("o_wr_ready high in reset");
    if (rst_n && wr_valid && !wr_ready) ready_low_cycles++;
  end

  // READ CHECKS
  always @(posedge clk) begin
    if (rst_n && reads.size() > 0 && reads[0].due == cycle) begin
      read_t r;
      r = reads.pop_front();
      for (int l = 0; l < NLAYER; l++) begin
        int unsigned re[M_PRB_RE];
        int stream;
        int kept;
        logic [BEAT_W-1:0] expected;
        stream = r.carrier * NLAYER + l;
        kept   = gfh_dpi_jb_read(stream, r.sym, r.prb, re);
        for (int k = 0; k < RE_PER_BEAT; k++) expected[32*k+:32] = re[4*r.word+k];
        if (r.exact && rd_vbit[l] !== 1'(kept))
          error($sformatf(
                "stream %0d sym %0d prb %0d word %0d: valid %b, expected %0d",
                stream,
                r.sym,
                r.prb,
                r.word,
                rd_vbit[l],
                kept
                ));
        if (rd_vbit[l] === 1'b1) begin
          valid_reads++;
          if (kept == 0)
            error($sformatf("stream %0d sym %0d prb %0d: valid but never kept", stream, r.sym, r.prb
                  ));
          else if (rd_data[l] !== expected)
            error($sformatf(
                  "stream %0d sym %0d prb %0d word %0d: data %h, expected %h",
                  stream,
                  r.sym,
                  r.prb,
                  r.word,
                  rd_data[l],
                  expected
                  ));
        end
      end
    end
  end

  // JOBS
  function automatic int wrap_time(longint t);
    longint p;
    p = longint'(PERIOD_CYC);
    return int'(((t % p) + p) % p);
  endfunction

  function automatic int pick_arrival(int sym, arrival_e kind);
    longint air;
    longint open_at;
    longint close_at;
    air = longint'(gfh_dpi_air_time(sym));
    open_at = air - longint'(cfg.dl_open);
    close_at = air - longint'(cfg.dl_close);
    case (kind)
      ARR_AT_OPEN: return wrap_time(open_at);
      ARR_AT_CLOSE: return wrap_time(close_at);
      ARR_BEFORE_OPEN: return wrap_time(open_at - 1 - $urandom_range(3));
      ARR_AFTER_CLOSE: return wrap_time(close_at + 1 + $urandom_range(3));
      ARR_FAR:
      return wrap_time(air + ($urandom_range(1) ? 1 : -1) * longint'($urandom_range(100000000)));
      default: return wrap_time(open_at + longint'($urandom_range(32'(close_at - open_at))));
    endcase
  endfunction

  function automatic arrival_e random_kind();
    int r;
    r = $urandom_range(99);
    if (r < 70) return ARR_INSIDE;
    if (r < 76) return ARR_AT_OPEN;
    if (r < 82) return ARR_AT_CLOSE;
    if (r < 88) return ARR_BEFORE_OPEN;
    if (r < 94) return ARR_AFTER_CLOSE;
    return ARR_FAR;
  endfunction

  function automatic job_t make_job(int stream, int sym, int prb, arrival_e kind);
    job_t j;
    j.stream = stream;
    j.sym = sym;
    j.prb = prb;
    j.arrival = pick_arrival(sym, kind);
    for (int i = 0; i < M_PRB_RE; i++) j.re[i] = $urandom;
    return j;
  endfunction

  // Jobs for symbols head + first .. head + last, with duplicates, shuffled
  task automatic make_jobs(int count, int first, int last, int dup_percent, output job_t jobs[$],
                           input int only_stream = -1);
    jobs.delete();
    for (int i = 0; i < count; i++) begin
      job_t j;
      if (jobs.size() > 0 && $urandom_range(99) < dup_percent) begin
        j = jobs[$urandom_range(jobs.size()-1)];
        for (int k = 0; k < M_PRB_RE; k++) j.re[k] = $urandom;
        if ($urandom_range(1)) j.arrival = pick_arrival(j.sym, ARR_INSIDE);
      end else begin
        j = make_job(
            (only_stream < 0) ? $urandom_range(
                NSTREAM - 1
            ) : only_stream,
            gfh_dpi_sym_add(
                head_model, first + $urandom_range(last - first)
            ),
            $urandom_range(
                NPRB_MAX - 1
            ),
            random_kind()
        );
      end
      jobs.push_back(j);
    end
    jobs.shuffle();
  endtask

  // WRITE DRIVER
  task automatic send_prb(job_t j, int gap_percent);
    void'(gfh_dpi_uplane_prb(j.stream, j.sym, j.prb, j.arrival, j.re));
    prbs_sent++;
    for (int w = 0; w < JB_WORDS_PER_PRB; w++) begin
      while ($urandom_range(
          99
      ) < gap_percent && !abort) begin
        wr_valid <= 1'b0;
        wr.data  <= {$urandom, $urandom, $urandom, $urandom};
        @(posedge clk);
      end
      wr_valid   <= 1'b1;
      wr.stream  <= STREAM_W'(j.stream);
      wr.sym_idx <= sym_idx_t'(j.sym);
      wr.prb     <= PRB_W'(j.prb);
      wr.word    <= 2'(w);
      wr.arrival <= time_t'(j.arrival);
      for (int k = 0; k < RE_PER_BEAT; k++) wr.data[32*k+:32] <= j.re[4*w+k];
      @(posedge clk);
      while (!wr_ready && !abort) @(posedge clk);
      if (abort) return;
    end
  endtask

  task automatic writer(job_t jobs[$], int gap_percent);
    foreach (jobs[i]) begin
      if (abort) break;
      send_prb(jobs[i], gap_percent);
    end
    wr_valid <= 1'b0;
    @(posedge clk);
    writer_done = 1'b1;
  endtask

  // READ DRIVER
  // Play-out reads a layer bank at most once in READ_SPACING cycles, so reads of one carrier wait
  task automatic issue_read(int carrier, int prb, int word, bit exact);
    read_t r;
    while (cycle - last_read[carrier] < READ_SPACING) read_idle(1);
    last_read[carrier] = cycle;
    rd_req     <= 1'b1;
    rd_carrier <= CAR_W'(carrier);
    rd_prb     <= PRB_W'(prb);
    rd_word    <= 2'(word);
    r.due = cycle + 1 + JB_RD_LAT;
    r.carrier = carrier;
    r.prb = prb;
    r.word = word;
    r.sym = head_model;
    r.exact = exact;
    reads.push_back(r);
    @(posedge clk);
  endtask

  task automatic read_idle(int count);
    rd_req     <= 1'b0;
    rd_carrier <= CAR_W'($urandom);
    rd_prb     <= PRB_W'($urandom);
    repeat (count) @(posedge clk);
  endtask

  // Play-out paced reads, and bursts that read both carriers at the highest rate allowed
  task automatic reader(int burst_percent);
    while (!writer_done && !abort) begin
      int mode;
      mode = $urandom_range(99);
      if (mode < burst_percent) begin
        int carrier;
        carrier = $urandom_range(1);
        repeat (1 + $urandom_range(
            200
        )) begin
          if (abort) break;
          issue_read(carrier, $urandom_range(NPRB_MAX - 1), $urandom_range(2), 1'b0);
          carrier = 1 - carrier;
          read_idle(READ_SPACING / 2 - 1);
        end
        read_idle(1 + $urandom_range(20));
      end else if (mode < 80) begin
        repeat (1 + $urandom_range(
            30
        )) begin
          if (abort) break;
          issue_read($urandom_range(1), $urandom_range(NPRB_MAX - 1), $urandom_range(2), 1'b0);
          read_idle(7);
        end
      end else begin
        read_idle(1 + $urandom_range(20));
      end
    end
    read_idle(1);
  endtask

  task automatic traffic(job_t jobs[$], int gap_percent, int burst_percent);
    writer_done = 1'b0;
    fork
      writer(jobs, gap_percent);
      reader(burst_percent);
    join
  endtask

  // Every word of the head symbol of both carriers, checked against the model
  task automatic full_check();
    for (int p = 0; p < NPRB_MAX; p++)
      for (int w = 0; w < JB_WORDS_PER_PRB; w++)
        for (int c = 0; c < NCARRIER; c++) begin
          issue_read(c, p, w, 1'b1);
          read_idle(READ_SPACING / 2 - 1);
          full_reads++;
        end
    read_idle(JB_RD_LAT + 2);
  endtask

  // COUNTERS AND HEAD
  task automatic check_counters(string where);
    for (int i = 0; i < NCNT; i++) begin
      longint unsigned expected;
      int stream;
      int offset;
      stream = (int'(i) - C_DL_STREAM) / 8;
      offset = (int'(i) - C_DL_STREAM) % 8;
      if (i >= C_DL_STREAM && i < C_UL_STREAM &&
          (offset == CD_EARLY || offset == CD_LATE || offset == CD_DUPLICATE))
        expected = longint'(gfh_dpi_counter(i));
      else expected = 0;
      // Before lock a drop may be counted early or late, so only the sum is checked below
      if (i >= C_DL_STREAM && i < C_UL_STREAM && (offset == CD_EARLY || offset == CD_LATE) &&
          unlocked_drops[stream] != 0)
        continue;
      if (count_seen[i] != expected)
        error($sformatf("%s: counter %0d is %0d, expected %0d", where, i, count_seen[i], expected));
    end
    for (int s = 0; s < NSTREAM; s++) begin
      int early_index;
      int late_index;
      longint unsigned model_early;
      longint unsigned model_late;
      if (unlocked_drops[s] == 0) continue;
      early_index = C_DL_STREAM + 8 * s + CD_EARLY;
      late_index  = C_DL_STREAM + 8 * s + CD_LATE;
      model_early = gfh_dpi_counter(early_index);
      model_late  = gfh_dpi_counter(late_index);
      if (count_seen[early_index] + count_seen[late_index] != model_early + model_late ||
          !(count_seen[late_index] == model_late ||
            count_seen[late_index] + unlocked_drops[s] == model_late))
        error($sformatf(
              "%s: stream %0d early %0d late %0d, expected %0d and %0d (%0d before lock)",
              where,
              s,
              count_seen[early_index],
              count_seen[late_index],
              model_early,
              model_late,
              unlocked_drops[s]
              ));
    end
  endtask

  task automatic check_head(string where);
    if (head_model < 0) begin
      if (head_valid !== 1'b0) error($sformatf("%s: o_head_valid set before a rebase", where));
    end else if (head_valid !== 1'b1 || int'(head_sym) != head_model) begin
      error($sformatf("%s: head %b %0d, expected %0d", where, head_valid, head_sym, head_model));
    end
  endtask

  task automatic settle();
    read_idle(SETTLE_CYC);
  endtask

  task automatic quiesce_and_check(string where);
    if (verbose) $display("jb: cycle %0d, %s", cycle, where);
    settle();
    check_head(where);
    check_counters(where);
    full_check();
  endtask

  // PLAY-OUT EVENTS
  task automatic release_head();
    jb_release <= 1'b1;
    @(posedge clk);
    jb_release <= 1'b0;
    gfh_dpi_dl_done(head_model);
    head_model = gfh_dpi_dl_head();
    settle();
  endtask

  task automatic rebase_to(int sym);
    rebase     <= 1'b1;
    rebase_sym <= sym_idx_t'(sym);
    @(posedge clk);
    rebase <= 1'b0;
    gfh_dpi_dl_rebase(sym);
    head_model = gfh_dpi_dl_head();
    settle();
  endtask

  // SETUP
  task automatic configure();
    gfh_dpi_reset();
    gfh_dpi_cfg_windows(DL_OPEN_NS, DL_CLOSE_NS, DL_PLAYOUT_NS, 0, 0, 0, 0);
    cfg = '0;
    cfg.dl_open = CYCW_W'(gfh_dpi_ns_to_cycles(DL_OPEN_NS));
    cfg.dl_close = CYCW_W'(gfh_dpi_ns_to_cycles(DL_CLOSE_NS));
    cfg.dl_playout = CYCW_W'(gfh_dpi_ns_to_cycles(DL_PLAYOUT_NS));
    cfg.ethertype = ETHERTYPE_DEFAULT;
    head_model = -1;
    for (int i = 0; i < NCNT; i++) count_seen[i] = 0;
    for (int s = 0; s < NSTREAM; s++) unlocked_drops[s] = 0;
  endtask

  task automatic set_locked(bit locked);
    tbs.locked <= locked;
    gfh_dpi_set_locked(int'(locked));
    @(posedge clk);
  endtask

  // Reset in the middle of traffic, then an access in the first cycle after it
  task automatic reset_during_traffic(job_t jobs[$]);
    job_t j;
    abort = 1'b0;
    writer_done = 1'b0;
    fork
      writer(jobs, 10);
      reader(30);
      begin
        repeat (200 + $urandom_range(800)) @(posedge clk);
        rst_n <= 1'b0;
        abort = 1'b1;
      end
    join
    wr_valid <= 1'b0;
    rd_req   <= 1'b0;
    reads.delete();
    repeat (4) @(posedge clk);
    configure();
    tbs.locked <= 1'b0;
    rst_n <= 1'b1;
    abort = 1'b0;
    j = make_job(1, FIRST_HEAD, 3, ARR_INSIDE);
    unlocked_drops[j.stream]++;
    fork
      send_prb(j, 0);
      begin
        issue_read(0, 3, 0, 1'b1);
        read_idle(1);
      end
    join
    wr_valid <= 1'b0;
    settle();
  endtask

  // SEQUENCE
  initial begin
    job_t jobs [$];
    job_t j;
    int   base;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    verbose    = $test$plusargs("verbose");
    rst_n      = 1'b0;
    tbs        = '0;
    tbs.now    = time_t'(gfh_dpi_air_time(FIRST_HEAD) - 200000);
    wr_valid   = 1'b0;
    wr         = '0;
    jb_release = 1'b0;
    rebase     = 1'b0;
    rebase_sym = '0;
    rd_req     = 1'b0;
    rd_carrier = '0;
    rd_prb     = '0;
    rd_word    = '0;
    abort      = 1'b0;
    configure();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check_head("after reset");

    // before lock every PRB is dropped
    for (int i = 0; i < 20; i++) begin
      j = make_job(
          $urandom_range(
              NSTREAM - 1
          ),
          gfh_dpi_sym_add(
              FIRST_HEAD, $urandom_range(5)
          ),
          $urandom_range(
              NPRB_MAX - 1
          ),
          ARR_INSIDE
      );
      unlocked_drops[j.stream]++;
      send_prb(j, 0);
    end

    // locked with no head, the ring holds nothing
    wr_valid <= 1'b0;
    settle();
    set_locked(1'b1);
    for (int i = 0; i < 20; i++)
    send_prb(make_job(
             $urandom_range(
                 NSTREAM - 1
             ),
             gfh_dpi_sym_add(
                 FIRST_HEAD, $urandom_range(5)
             ),
             $urandom_range(
                 NPRB_MAX - 1
             ),
             ARR_INSIDE
             ), 0);
    wr_valid <= 1'b0;
    quiesce_and_check("no head");

    // first head, ring across the symbol-index wrap
    rebase_to(FIRST_HEAD);
    check_head("first rebase");
    make_jobs(2000, 0, 8, 8, jobs);
    traffic(jobs, 20, 25);
    quiesce_and_check("first fill");

    // symbol head + 6 is outside the ring while the head holds its slot
    for (int i = 0; i < 30; i++)
    send_prb(make_job(
             $urandom_range(
                 NSTREAM - 1
             ),
             gfh_dpi_sym_add(
                 head_model, 6
             ),
             $urandom_range(
                 NPRB_MAX - 1
             ),
             ARR_INSIDE
             ), 0);
    wr_valid <= 1'b0;
    quiesce_and_check("slot held");

    // release and reuse around the ring, refilling the slot freed each time
    for (int step = 0; step < 8; step++) begin
      release_head();
      quiesce_and_check($sformatf("release %0d", step));
      make_jobs(400, 5, 6, 5, jobs);
      traffic(jobs, 30, 10);
      quiesce_and_check($sformatf("refill %0d", step));
    end

    // rebase forward keeps the symbols still in the ring
    make_jobs(1500, 0, 5, 5, jobs);
    traffic(jobs, 10, 20);
    settle();
    rebase_to(gfh_dpi_sym_add(head_model, 2));
    quiesce_and_check("rebase +2");
    for (int step = 0; step < 3; step++) begin
      release_head();
      quiesce_and_check($sformatf("after rebase release %0d", step));
    end

    // rebase onto the head changes nothing
    make_jobs(800, 0, 5, 5, jobs);
    traffic(jobs, 0, 0);
    settle();
    rebase_to(head_model);
    quiesce_and_check("rebase same");

    // far jumps forward and back empty the ring
    rebase_to(gfh_dpi_sym_add(head_model, 1000));
    quiesce_and_check("rebase +1000");
    make_jobs(800, 0, 6, 5, jobs);
    traffic(jobs, 0, 30);
    quiesce_and_check("fill after jump");
    rebase_to(gfh_dpi_sym_sub(head_model, 5000));
    quiesce_and_check("rebase -5000");
    make_jobs(800, 0, 6, 5, jobs);
    traffic(jobs, 5, 10);
    quiesce_and_check("fill after back jump");

    // reads at the highest rate against back-to-back writes, all to one bank and then to all
    make_jobs(1500, 0, 5, 3, jobs, 1 + $urandom_range(NSTREAM - 2));
    traffic(jobs, 0, 100);
    quiesce_and_check("read bursts, one bank");
    make_jobs(1500, 0, 5, 3, jobs);
    traffic(jobs, 0, 100);
    quiesce_and_check("read bursts");
    $display("jb: write port held off for %0d cycles during read bursts", ready_low_cycles);

    // reset in the middle of traffic
    make_jobs(3000, 0, 5, 3, jobs);
    reset_during_traffic(jobs);
    check_head("after mid-traffic reset");
    base = gfh_dpi_sym_add(head_model < 0 ? FIRST_HEAD : head_model, 100);
    set_locked(1'b1);
    rebase_to(base);
    quiesce_and_check("empty after reset");
    make_jobs(1500, 0, 8, 5, jobs);
    traffic(jobs, 10, 20);
    quiesce_and_check("fill after reset");
    for (int step = 0; step < 6; step++) begin
      release_head();
      quiesce_and_check($sformatf("after reset release %0d", step));
    end

    if (errors != 0) fail_now($sformatf("%0d errors, first: %s", errors, first_error));
    $display("jb: %0d PRBs sent, %0d full reads, %0d valid layer reads", prbs_sent, full_reads,
             valid_reads);
    $display("PASS jb");
    $finish;
  end

endmodule
