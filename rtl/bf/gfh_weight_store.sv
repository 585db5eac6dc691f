// Beam weight store with an active and a shadow copy of every beam row.
module gfh_weight_store
  import gfh_pkg::*;
#(
    parameter int unsigned BOUNDARY_LAT = PLAYOUT_BOUNDARY_LAT  // boundary cycle to i_boundary
) (
    input logic i_clk,
    input logic i_rst_n,

    // CONSUMER READ
    input  logic                    i_rd_req,
    input  logic [       CAR_W-1:0] i_rd_carrier,
    input  logic [      BEAM_W-1:0] i_rd_beam,
    output logic [WEIGHT_ROW_W-1:0] o_rd_row,

    // SLOT BOUNDARY
    input logic      i_boundary,
    input slot_idx_t i_boundary_slot,

    // APB ACCESS
    input  logic              i_apb_req,
    input  logic              i_apb_write,
    input  logic [ CAR_W-1:0] i_apb_carrier,
    input  logic [BEAM_W-1:0] i_apb_beam,
    input  logic [ ANT_W-1:0] i_apb_ant,
    input  logic [      31:0] i_apb_wdata,
    output logic              o_apb_ack,
    output logic [      31:0] o_apb_rdata,

    // COMMIT
    input  logic      i_commit_req,
    input  slot_idx_t i_commit_slot,
    output logic      o_commit_pending,
    output logic      o_late_evt
);

  localparam int unsigned ENTRY_W = CAR_W + BEAM_W;
  localparam int unsigned NENTRY = NCARRIER * NBEAM;
  localparam int unsigned ROW_ADDR_W = ENTRY_W + 1;  // {carrier, copy, beam}
  localparam int unsigned NROW = 2 * NENTRY;
  localparam int unsigned WORD_W = RE_W;
  localparam slot_idx_t COMMIT_REACH = slot_idx_t'(SLOT_PER_PERIOD / 2);
  localparam int unsigned ARM_W = $clog2(BOUNDARY_LAT + 1);

  typedef enum logic [2:0] {
    AS_IDLE,
    AS_LOOKUP,
    AS_READ,
    AS_WAIT,
    AS_WRITE
  } apb_state_e;

  function automatic logic [ROW_ADDR_W-1:0] row_addr(
      input logic [CAR_W-1:0] carrier, input logic copy, input logic [BEAM_W-1:0] beam);
    row_addr = {carrier, copy, beam};
  endfunction

  function automatic logic [WEIGHT_ROW_W-1:0] merge_word(input logic [WEIGHT_ROW_W-1:0] row,
                                                         input logic [ANT_W-1:0] ant,
                                                         input logic [WORD_W-1:0] word);
    logic [WEIGHT_ROW_W-1:0] merged;
    merged = row;
    merged[ant*WORD_W+:WORD_W] = word;
    merge_word = merged;
  endfunction

  // ENTRY STATE
  logic       [      NENTRY-1:0] select_r;  // copy read by the consumer
  logic       [      NENTRY-1:0] dirty_r;  // other copy holds uncommitted writes
  logic       [      NENTRY-1:0] committed_r;  // selected copy has been committed once

  // COMMIT STATE
  logic                          pending_r;
  logic       [       ARM_W-1:0] arm_wait_r;  // cycles until the boundary check may take it
  slot_idx_t                     target_r;
  logic                          late_r;
  logic                          target_reached;
  logic                          apply;

  // CONSUMER READ PIPELINE
  logic       [     ENTRY_W-1:0] rd_entry;
  logic                          rd_ram_r;  // owns the RAM port this cycle
  logic       [  ROW_ADDR_W-1:0] rd_addr_r;
  logic                          rd_zero_r;
  logic                          rd_data_r;
  logic                          rd_data_zero_r;
  logic       [WEIGHT_ROW_W-1:0] rd_row_r;

  // APB READ-MODIFY-WRITE
  apb_state_e                    apb_state_r;
  logic       [     ENTRY_W-1:0] apb_entry_r;
  logic       [       CAR_W-1:0] apb_carrier;
  logic       [      BEAM_W-1:0] apb_beam;
  logic                          apb_write_r;
  logic       [       ANT_W-1:0] apb_ant_r;
  logic       [      WORD_W-1:0] apb_wdata_r;
  logic                          apb_src_copy_r;
  logic                          apb_dst_copy_r;
  logic       [WEIGHT_ROW_W-1:0] apb_row_r;
  logic                          apb_ack_r;
  logic       [      WORD_W-1:0] apb_rdata_r;
  logic                          apb_accept;
  logic                          apb_ram_read;
  logic                          apb_ram_write;

  // RAM PORT
  logic                          ram_en;
  logic                          ram_we;
  logic       [  ROW_ADDR_W-1:0] ram_addr;
  logic       [WEIGHT_ROW_W-1:0] ram_rdata;

  // COMMIT AT THE BOUNDARY
  // A target up to half a period behind the boundary slot counts as reached, so a commit whose
  // slot was passed, by a late write or a time step, applies at the next boundary.
  //
  // The consumer raises i_boundary BOUNDARY_LAT cycles after the boundary cycle, so a new commit
  // waits as many cycles before the check may take it. A commit completing in the boundary cycle
  // or up to the strobe then applies at the next boundary. The pending flag still refuses writes
  // from the cycle after the request.
  assign target_reached = slot_sub(i_boundary_slot, target_r) < COMMIT_REACH;
  assign apply = i_boundary && pending_r && (arm_wait_r == '0) && target_reached;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r  <= 1'b0;
      arm_wait_r <= '0;
      target_r   <= '0;
      late_r     <= 1'b0;
    end else begin
      late_r <= apply && (i_boundary_slot != target_r);
      if (apply) pending_r <= 1'b0;
      else if (i_commit_req && !pending_r) begin
        pending_r <= 1'b1;
        target_r  <= i_commit_slot;
      end
      if (i_commit_req && !pending_r) arm_wait_r <= ARM_W'(BOUNDARY_LAT);
      else if (arm_wait_r != '0) arm_wait_r <= arm_wait_r - 1'b1;
    end
  end

  assign o_commit_pending = pending_r;
  assign o_late_evt = late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_r    <= '0;
      dirty_r     <= '0;
      committed_r <= '0;
    end else if (apply) begin
      select_r    <= select_r ^ dirty_r;
      committed_r <= committed_r | dirty_r;
      dirty_r     <= '0;
    end else if (apb_ram_write) begin
      dirty_r[apb_entry_r] <= 1'b1;
    end
  end

  // CONSUMER READ
  // The copy is chosen in the request cycle, so a read in the cycle of a boundary that commits
  // still returns the old row.
  assign rd_entry = {i_rd_carrier, i_rd_beam};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ram_r  <= 1'b0;
      rd_data_r <= 1'b0;
    end else begin
      rd_ram_r  <= i_rd_req;
      rd_data_r <= rd_ram_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_addr_r      <= row_addr(i_rd_carrier, select_r[rd_entry], i_rd_beam);
    rd_zero_r      <= !committed_r[rd_entry];
    rd_data_zero_r <= rd_zero_r;
    if (rd_data_r) rd_row_r <= rd_data_zero_r ? '0 : ram_rdata;
  end

  assign o_rd_row = rd_row_r;

  // APB READ-MODIFY-WRITE
  // The CSR holds the request until the acknowledge, so a request seen with the acknowledge
  // is the one just finished. Consumer reads own the RAM port whenever they need it.
  assign apb_accept = (apb_state_r == AS_IDLE) && i_apb_req && !apb_ack_r;
  assign apb_ram_read = (apb_state_r == AS_READ) && !rd_ram_r;
  assign apb_ram_write = (apb_state_r == AS_WRITE) && !rd_ram_r;
  assign apb_carrier = apb_entry_r[ENTRY_W-1-:CAR_W];
  assign apb_beam = apb_entry_r[BEAM_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_state_r <= AS_IDLE;
      apb_ack_r   <= 1'b0;
    end else begin
      apb_ack_r <= 1'b0;
      unique case (apb_state_r)
        AS_IDLE: if (apb_accept) apb_state_r <= AS_LOOKUP;
        AS_LOOKUP: begin
          if (dirty_r[apb_entry_r] || committed_r[apb_entry_r]) apb_state_r <= AS_READ;
          else if (apb_write_r) apb_state_r <= AS_WRITE;
          else begin
            apb_state_r <= AS_IDLE;
            apb_ack_r   <= 1'b1;
          end
        end
        AS_READ: if (apb_ram_read) apb_state_r <= AS_WAIT;
        AS_WAIT: begin
          if (apb_write_r) apb_state_r <= AS_WRITE;
          else begin
            apb_state_r <= AS_IDLE;
            apb_ack_r   <= 1'b1;
          end
        end
        AS_WRITE: begin
          if (apb_ram_write) begin
            apb_state_r <= AS_IDLE;
            apb_ack_r   <= 1'b1;
          end
        end
        default: apb_state_r <= AS_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (apb_accept) begin
      apb_entry_r <= {i_apb_carrier, i_apb_beam};
      apb_write_r <= i_apb_write;
      apb_ant_r   <= i_apb_ant;
      apb_wdata_r <= i_apb_wdata;
    end

    // A dirty entry reads and writes its shadow, a clean one copies the selected row across
    if (apb_state_r == AS_LOOKUP) begin
      apb_src_copy_r <= select_r[apb_entry_r] ^ dirty_r[apb_entry_r];
      apb_dst_copy_r <= !select_r[apb_entry_r];
      apb_row_r      <= merge_word('0, apb_ant_r, apb_wdata_r);
      apb_rdata_r    <= '0;
    end

    if (apb_state_r == AS_WAIT) begin
      apb_row_r   <= merge_word(ram_rdata, apb_ant_r, apb_wdata_r);
      apb_rdata_r <= ram_rdata[apb_ant_r*WORD_W+:WORD_W];
    end
  end

  assign o_apb_ack = apb_ack_r;
  assign o_apb_rdata = apb_rdata_r;

  // RAM
  assign ram_en = rd_ram_r || apb_ram_read || apb_ram_write;
  assign ram_we = !rd_ram_r && apb_ram_write;
  assign ram_addr = rd_ram_r ? rd_addr_r : row_addr(
      apb_carrier, apb_ram_write ? apb_dst_copy_r : apb_src_copy_r, apb_beam
  );

  gfh_ram_sp #(
      .DEPTH(NROW),
      .WIDTH(WEIGHT_ROW_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(apb_row_r),
      .o_rdata(ram_rdata)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_commit_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_req |-> !pending_r)
  else $error("gfh_weight_store: commit request while a commit is pending");

  a_write_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apb_accept && i_apb_write |-> !pending_r)
  else $error("gfh_weight_store: weight write while a commit is pending");

  a_commit_during_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit_req |-> !(apb_state_r != AS_IDLE && apb_write_r))
  else $error("gfh_weight_store: commit request during a weight write");

  a_apb_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (apb_state_r != AS_IDLE) |-> i_apb_req)
  else $error("gfh_weight_store: APB request dropped before its acknowledge");

  a_apb_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apb_ack_r |=> !i_apb_req)
  else $error("gfh_weight_store: APB request held after its acknowledge");

  a_armed_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (arm_wait_r != '0) |-> pending_r)
  else $error("gfh_weight_store: commit held back with none pending");

  a_apply_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apply |-> !apb_ram_write)
  else $error("gfh_weight_store: boundary commit during a shadow write");

  a_read_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_rd_req))
  else $error("gfh_weight_store: i_rd_req unknown");
`endif

endmodule
