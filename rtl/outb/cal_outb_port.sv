// One root port's tagged CPU requests: queues, slots and tag values, timeouts and error reports.
`include "cal_assert.svh"

module cal_outb_port
  import cal_pkg::*;
  import cal_outb_pkg::*;
#(
    parameter int unsigned PortIndex = 0,
    parameter int unsigned NumSlots = 32,
    parameter int unsigned NumTxns = 36,
    parameter int unsigned TxnBase = 0,
    parameter int unsigned CpuIdWidth = 8,
    localparam int unsigned SlotWidth = $clog2(NumSlots),
    localparam int unsigned GenWidth = 8 - SlotWidth,
    localparam int unsigned NumGens = 1 << GenWidth,
    localparam int unsigned RamDepth = NumSlots * ChunkRows,
    localparam int unsigned RamAddrWidth = $clog2(RamDepth)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            normal_i,
    input  logic        [              7:0] pri_bus_i,
    input  logic        [    TickWidth-1:0] tick_count_i,
    input  logic        [ TimeoutWidth-1:0] timeout_i,
    input  logic                            epoch_flip_i,
    input  logic                            epoch_bank_i,
    input  logic                            tick_i,
    input  logic        [CplFenceTicks-1:0] fence_done_i,
    input  logic                            received_i,       // a CPU completion committed
    input  logic        [              7:0] received_tag_i,
    // READS
    input  logic                            rd_push_i,
    input  logic        [   CpuIdWidth-1:0] rd_push_id_i,
    input  cpu_rd_t                         rd_req_i,
    input  logic        [   AheadWidth-1:0] rd_push_ahead_i,
    output logic                            rd_room_o,
    output logic        [  TxnIdxWidth-1:0] rd_alloc_txn_o,
    input  logic        [      NumTxns-1:0] rd_has_pred_i,
    output logic                            offer_valid_o,
    output r_offer_t                        offer_o,
    output logic        [   CpuIdWidth-1:0] offer_id_o,
    input  logic                            offer_take_i,
    input  logic                            inflight_i,
    input  logic        [LocalIdxWidth-1:0] inflight_idx_i,
    input  r_done_t                         r_done_i,
    input  logic                            ram_re_i,
    input  logic        [ RamAddrWidth-1:0] ram_raddr_i,
    output logic        [    DataWidth-1:0] ram_rdata_o,
    // CONFIGURATION WRITES
    input  logic                            cw_push_i,
    input  treq_t                           cw_req_i,
    input  logic        [   AheadWidth-1:0] cw_ahead_i,
    output logic                            cw_full_o,
    output logic                            cw_pop_o,
    output logic                            wdone_valid_o,
    output logic        [  TxnIdxWidth-1:0] wdone_txn_o,
    output axi_resp_e                       wdone_resp_o,
    input  logic                            wdone_ack_i,
    input  logic                            posted_done_i,
    // ISSUE
    output logic                            issue_valid_o,
    output tlp_hdr_t                        issue_hdr_o,
    output logic                            issue_write_o,
    output logic        [             31:0] issue_wdata_o,
    output logic        [    SlotWidth-1:0] issue_slot_o,
    input  logic                            issue_grant_i,
    // TRANSMIT UNIT
    input  np_report_t                      np_i,
    output logic        [     NumSlots-1:0] live_o,
    // COMPLETIONS
    input  logic                            cpl_valid_i,
    output logic                            cpl_ready_o,
    input  egr_beat_t                       cpl_i,
    // STATUS
    output err_report_t                     err_o,
    output logic                            busy_o
);

  typedef enum logic [1:0] {
    SlotFree = 2'd0,
    SlotWait = 2'd1,
    SlotDone = 2'd2
  } slot_state_e;

  // SLOT TABLE
  slot_state_e [NumSlots-1:0] state_q, state_d;
  logic [NumSlots-1:0][GenWidth-1:0] gen_q, gen_d;
  logic [NumSlots-1:0][TxnIdxWidth-1:0] txn_q, txn_d;
  logic [NumSlots-1:0] write_q, write_d;
  logic [NumSlots-1:0] cfg_q, cfg_d;
  logic [NumSlots-1:0][4:0] next_dw_q, next_dw_d;
  logic [NumSlots-1:0][5:0] end_dw_q, end_dw_d;
  result_t [NumSlots-1:0] result_q, result_d;
  logic [1:0][NumSlots-1:0][NumGens-1:0] quarantine_q, quarantine_d;
  logic [NumSlots-1:0] timeout_pending_q, timeout_pending_d;
  logic [NumSlots-1:0] queued_q, queued_d;  // request not yet taken from its egress queue
  logic [NumSlots-1:0] taken_q, taken_d;  // taken by the transmit unit, first beat not yet moved
  logic [NumSlots-1:0] withdraw_q, withdraw_d;  // wait bound passed, answer held one cycle

  // READ TRANSACTIONS
  logic rd_valid;
  treq_t rd_head;
  logic rd_grant;
  logic [NumSlots-1:0] slot_done;
  logic read_free;
  logic [SlotWidth-1:0] read_free_slot;
  logic rd_queued;
  logic [SlotWidth-1:0] alloc_idx;

  cal_outb_rdtxn #(
      .PortIndex (PortIndex),
      .NumSlots  (NumSlots),
      .NumTxns   (NumTxns),
      .TxnBase   (TxnBase),
      .CpuIdWidth(CpuIdWidth)
  ) u_rdtxn (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .normal_i      (normal_i),
      .pri_bus_i     (pri_bus_i),
      .push_i        (rd_push_i),
      .push_id_i     (rd_push_id_i),
      .push_req_i    (rd_req_i),
      .push_ahead_i  (rd_push_ahead_i),
      .posted_done_i (posted_done_i),
      .room_o        (rd_room_o),
      .alloc_txn_o   (rd_alloc_txn_o),
      .has_pred_i    (rd_has_pred_i),
      .chunk_valid_o (rd_valid),
      .chunk_o       (rd_head),
      .chunk_grant_i (rd_grant),
      .chunk_slot_i  (alloc_idx),
      .slot_done_i   (slot_done),
      .slot_result_i (result_q),
      .offer_valid_o (offer_valid_o),
      .offer_o       (offer_o),
      .offer_id_o    (offer_id_o),
      .offer_take_i  (offer_take_i),
      .inflight_i    (inflight_i),
      .inflight_idx_i(inflight_idx_i),
      .done_i        (r_done_i),
      .free_o        (read_free),
      .free_slot_o   (read_free_slot),
      .queued_o      (rd_queued)
  );

  // CONFIGURATION WRITE QUEUE
  treq_t cw_head;
  logic cw_empty;
  logic cw_pop;
  logic cw_abort;
  logic cw_sel;
  treq_t head;
  logic head_valid;
  logic cw_clear;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(CfgWrDepth+1)-1:0] cw_count;  // only the assertions read it
  logic [$clog2(CfgWrDepth+1)-1:0] cw_fence_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cal_fifo #(
      .Width($bits(treq_t)),
      .Depth(CfgWrDepth)
  ) u_cfg_write_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (cw_push_i),
      .push_data_i(cw_req_i),
      .full_o     (cw_full_o),
      .pop_i      (cw_pop),
      .pop_data_o (cw_head),
      .empty_o    (cw_empty),
      .count_o    (cw_count)
  );

  cal_outb_fence #(
      .Depth(CfgWrDepth)
  ) u_cfg_write_fence (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (1'b0),
      .push_i       (cw_push_i),
      .push_ahead_i (cw_ahead_i),
      .pop_i        (cw_pop),
      .posted_done_i(posted_done_i),
      .head_clear_o (cw_clear),
      .count_o      (cw_fence_count)
  );

  // SLOT CHOICE
  // A slot whose timeout is still to be reported keeps its request header until it is.
  logic [NumSlots-1:0] slot_free;
  logic slot_avail;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      slot_free[s] = (state_q[s] == SlotFree) && !timeout_pending_q[s] && !queued_q[s] &&
          !quarantine_q[0][s][gen_q[s]] && !quarantine_q[1][s][gen_q[s]];
    end
  end

  cal_outb_pick #(
      .NumReqs   (NumSlots),
      .RoundRobin(1'b0)
  ) u_slot_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (slot_free),
      .take_i (issue_grant_i),
      .valid_o(slot_avail),
      .idx_o  (alloc_idx)
  );

  // ISSUE
  // Configuration writes go first, because they are few and each holds a write response. One
  // still behind a posted write lets an older read go.
  assign cw_abort = !cw_empty && !normal_i;
  assign cw_sel = !cw_empty && cw_clear;
  assign head = cw_sel ? cw_head : rd_head;
  assign head_valid = normal_i && (cw_sel || rd_valid);

  always_comb begin
    issue_hdr_o = head.hdr;
    issue_hdr_o[1][15:8] = {gen_q[alloc_idx], alloc_idx};
  end
  assign issue_valid_o = head_valid && slot_avail;
  assign issue_write_o = head.write;
  assign issue_wdata_o = head.wdata;
  assign issue_slot_o = alloc_idx;
  assign rd_grant = issue_grant_i && !cw_sel;

  // CONFIGURATION WRITE ANSWERS
  logic [NumSlots-1:0] write_done;
  logic write_done_any;
  logic [SlotWidth-1:0] write_done_idx;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      write_done[s] = (state_q[s] == SlotDone) && write_q[s];
    end
  end

  cal_outb_pick #(
      .NumReqs   (NumSlots),
      .RoundRobin(1'b0)
  ) u_write_done_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (write_done),
      .take_i (wdone_ack_i && write_done_any),
      .valid_o(write_done_any),
      .idx_o  (write_done_idx)
  );

  assign wdone_valid_o = write_done_any || cw_abort;
  assign wdone_txn_o = write_done_any ? txn_q[write_done_idx] : cw_head.txn;
  assign wdone_resp_o = write_done_any ? result_q[write_done_idx].resp : AxiRespSlvErr;
  assign cw_pop = (issue_grant_i && cw_sel) || (wdone_ack_i && !write_done_any && cw_abort);
  assign cw_pop_o = cw_pop;

  // COMPLETIONS
  logic [NumSlots-1:0] slot_wait;
  logic progress;
  logic [SlotWidth-1:0] progress_slot;
  logic [4:0] progress_dw;
  logic finalize;
  logic [SlotWidth-1:0] final_slot;
  result_t final_result;
  logic busy_valid;
  logic [SlotWidth-1:0] busy_slot;
  logic cpl_err_valid;
  err_type_e cpl_err_type;
  tlp_hdr_t cpl_err_hdr;
  logic checked;
  logic [SlotWidth-1:0] checked_slot;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      slot_wait[s] = (state_q[s] == SlotWait);
    end
  end

  cal_outb_cpl #(
      .NumSlots(NumSlots)
  ) u_cpl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .normal_i       (normal_i),
      .slot_wait_i    (slot_wait),
      .slot_gen_i     (gen_q),
      .slot_cfg_i     (cfg_q),
      .slot_write_i   (write_q),
      .slot_next_dw_i (next_dw_q),
      .slot_end_dw_i  (end_dw_q),
      .cpl_valid_i    (cpl_valid_i),
      .cpl_ready_o    (cpl_ready_o),
      .cpl_i          (cpl_i),
      .progress_o     (progress),
      .progress_slot_o(progress_slot),
      .progress_dw_o  (progress_dw),
      .finalize_o     (finalize),
      .final_slot_o   (final_slot),
      .final_result_o (final_result),
      .busy_valid_o   (busy_valid),
      .busy_slot_o    (busy_slot),
      .checked_o      (checked),
      .checked_slot_o (checked_slot),
      .ram_re_i       (ram_re_i),
      .ram_raddr_i    (ram_raddr_i),
      .ram_rdata_o    (ram_rdata_o),
      .err_valid_o    (cpl_err_valid),
      .err_type_o     (cpl_err_type),
      .err_hdr_o      (cpl_err_hdr)
  );

  // TIMEOUTS
  // A sent request that expires waits for its port's completion fence, so that a
  // completion the port received by the expiry is counted in its slot, and then for
  // every counted completion to be checked. A request not yet sent waits for neither.
  logic report_taken;
  logic [SlotWidth-1:0] report_slot_q;
  logic left_valid;
  logic [SlotWidth-1:0] left_slot;
  logic moved_valid;
  logic [SlotWidth-1:0] moved_slot;
  logic [GenWidth-1:0] moved_gen;
  logic moved;
  logic [NumSlots-1:0] sent;
  logic [NumSlots-1:0] expired;
  logic [NumSlots-1:0] timeout_release;

  assign left_valid = np_i.left.valid && !np_i.left.peer;
  assign left_slot = np_i.left.tag[SlotWidth-1:0];
  assign moved_valid = np_i.moved.valid && !np_i.moved.peer;
  assign {moved_gen, moved_slot} = np_i.moved.tag;
  assign moved = moved_valid && normal_i && (state_q[moved_slot] == SlotWait) &&
      (moved_gen == gen_q[moved_slot]);

  cal_outb_timer #(
      .NumSlots(NumSlots)
  ) u_timer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .normal_i      (normal_i),
      .tick_i        (tick_i),
      .tick_count_i  (tick_count_i),
      .timeout_i     (timeout_i),
      .fence_done_i  (fence_done_i),
      .slot_wait_i   (slot_wait),
      .slot_gen_i    (gen_q),
      .start_i       (issue_grant_i),
      .start_slot_i  (alloc_idx),
      .moved_i       (moved),
      .moved_slot_i  (moved_slot),
      .received_i    (received_i),
      .received_tag_i(received_tag_i),
      .checked_i     (checked),
      .checked_slot_i(checked_slot),
      .sent_o        (sent),
      .expired_o     (expired),
      .release_o     (timeout_release)
  );

  // SLOT UPDATE
  // A request still in its egress queue at the wait bound is withdrawn: the transmit
  // unit sees the slot no longer live, and the slot answers one cycle later unless the
  // request was reported taken in that cycle. A request taken and not yet moved is
  // answered only after it moved or was dropped unsent.
  always_comb begin
    state_d = state_q;
    gen_d = gen_q;
    txn_d = txn_q;
    write_d = write_q;
    cfg_d = cfg_q;
    next_dw_d = next_dw_q;
    end_dw_d = end_dw_q;
    result_d = result_q;
    quarantine_d = quarantine_q;
    timeout_pending_d = timeout_pending_q;
    queued_d = queued_q;
    taken_d = taken_q;
    withdraw_d = withdraw_q;

    if (epoch_flip_i) begin
      quarantine_d[!epoch_bank_i] = '0;
    end

    for (int unsigned s = 0; s < NumSlots; s++) begin
      logic left_hit;
      logic moved_hit;
      logic held;
      left_hit = left_valid && (left_slot == SlotWidth'(s));
      moved_hit = moved_valid && (moved_slot == SlotWidth'(s)) && (moved_gen == gen_q[s]);
      held = taken_q[s] || (left_hit && np_i.taken);

      // Transmit unit reports
      if (left_hit) begin
        queued_d[s]   = 1'b0;
        taken_d[s]    = np_i.taken;
        withdraw_d[s] = 1'b0;
      end
      if (moved_hit || np_i.lost) begin
        taken_d[s] = 1'b0;
      end

      if (state_q[s] == SlotWait) begin
        if (!normal_i) begin
          state_d[s] = SlotDone;
          result_d[s] = '{resp: AxiRespSlvErr, ones: 1'b1};
          quarantine_d[epoch_bank_i][s][gen_q[s]] = 1'b1;
          gen_d[s] = gen_q[s] + 1'b1;
        end else if (!moved_hit && expired[s] && !held &&
                     !(busy_valid && (busy_slot == SlotWidth'(s)))) begin
          if (queued_q[s] && !left_hit && !withdraw_q[s]) begin
            withdraw_d[s] = 1'b1;
          end else if (!sent[s] || timeout_release[s]) begin
            state_d[s] = SlotDone;
            result_d[s] = '{resp: AxiRespSlvErr, ones: 1'b1};
            quarantine_d[epoch_bank_i][s][gen_q[s]] = 1'b1;
            gen_d[s] = gen_q[s] + 1'b1;
            timeout_pending_d[s] = 1'b1;
            withdraw_d[s] = 1'b0;
          end
        end
      end
    end

    // A port that is not normal drops its requests wherever they wait
    if (!normal_i) begin
      queued_d   = '0;
      taken_d    = '0;
      withdraw_d = '0;
    end

    // Completion accepted
    if (progress) begin
      next_dw_d[progress_slot] = progress_dw;
    end
    if (finalize) begin
      state_d[final_slot]  = SlotDone;
      result_d[final_slot] = final_result;
    end

    // Answered
    if (read_free) begin
      state_d[read_free_slot] = SlotFree;
    end
    if (wdone_ack_i && write_done_any) begin
      state_d[write_done_idx] = SlotFree;
    end
    if (report_taken) begin
      timeout_pending_d[report_slot_q] = 1'b0;
    end

    // Issued
    if (issue_grant_i) begin
      state_d[alloc_idx] = SlotWait;
      txn_d[alloc_idx] = head.txn;
      write_d[alloc_idx] = head.write;
      cfg_d[alloc_idx] = head.cfg;
      next_dw_d[alloc_idx] = head.start_dw;
      end_dw_d[alloc_idx] = head.end_dw;
      queued_d[alloc_idx] = 1'b1;
      taken_d[alloc_idx] = 1'b0;
      withdraw_d[alloc_idx] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: SlotFree};
      gen_q <= '0;
      txn_q <= '0;
      write_q <= '0;
      cfg_q <= '0;
      next_dw_q <= '0;
      end_dw_q <= '0;
      result_q <= '0;
      quarantine_q <= '0;
      timeout_pending_q <= '0;
      queued_q <= '0;
      taken_q <= '0;
      withdraw_q <= '0;
    end else begin
      state_q <= state_d;
      gen_q <= gen_d;
      txn_q <= txn_d;
      write_q <= write_d;
      cfg_q <= cfg_d;
      next_dw_q <= next_dw_d;
      end_dw_q <= end_dw_d;
      result_q <= result_d;
      quarantine_q <= quarantine_d;
      timeout_pending_q <= timeout_pending_d;
      queued_q <= queued_d;
      taken_q <= taken_d;
      withdraw_q <= withdraw_d;
    end
  end

  // A waiting slot's request may be sent until it is withdrawn
  assign live_o = slot_wait & ~withdraw_q;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      slot_done[s] = (state_q[s] == SlotDone);
    end
  end

  // REQUEST HEADERS
  // Kept per slot for the timeout report.
  logic report_read;
  logic [SlotWidth-1:0] report_pick;
  logic report_busy_q;
  logic report_loaded_q;
  tlp_hdr_t report_hdr_q;
  tlp_hdr_t header_rdata;

  // The slot whose report is under way stays pending until the report is sent.
  logic [NumSlots-1:0] report_wanted;
  logic report_any;

  always_comb begin
    report_wanted = timeout_pending_q;
    if (report_busy_q) begin
      report_wanted[report_slot_q] = 1'b0;
    end
  end

  cal_outb_pick #(
      .NumReqs   (NumSlots),
      .RoundRobin(1'b0)
  ) u_report_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (report_wanted),
      .take_i (report_read),
      .valid_o(report_any),
      .idx_o  (report_pick)
  );

  assign report_read = !report_busy_q && report_any;

  cal_ram_1r1w #(
      .Width($bits(tlp_hdr_t)),
      .Depth(NumSlots)
  ) u_headers (
      .clk_i  (clk_i),
      .we_i   (issue_grant_i),
      .waddr_i(alloc_idx),
      .wdata_i(issue_hdr_o),
      .re_i   (report_read),
      .raddr_i(report_pick),
      .rdata_o(header_rdata)
  );

  // ERROR REPORTS
  // A completion error goes out at once. A timeout report waits for a cycle without one.
  err_report_t err_q;

  assign report_taken = report_loaded_q && !cpl_err_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_busy_q <= 1'b0;
      report_loaded_q <= 1'b0;
      report_slot_q <= '0;
      report_hdr_q <= '0;
      err_q <= '0;
    end else begin
      if (report_read) begin
        report_busy_q <= 1'b1;
        report_slot_q <= report_pick;
      end
      if (report_busy_q && !report_loaded_q) begin
        report_loaded_q <= 1'b1;
        report_hdr_q <= header_rdata;
      end
      if (report_taken) begin
        report_busy_q   <= 1'b0;
        report_loaded_q <= 1'b0;
      end

      err_q <= '0;
      err_q.port <= PortIdxWidth'(PortIndex);
      if (cpl_err_valid) begin
        err_q.valid <= 1'b1;
        err_q.err <= cpl_err_type;
        err_q.has_hdr <= 1'b1;
        err_q.hdr <= cpl_err_hdr;
      end else if (report_loaded_q) begin
        err_q.valid <= 1'b1;
        err_q.err <= ErrCplTimeout;
        err_q.has_hdr <= 1'b1;
        err_q.hdr <= report_hdr_q;
      end
    end
  end

  assign err_o  = err_q;

  // OPEN REQUESTS
  // A request is open while it is queued or its tag waits for a completion.
  assign busy_o = !cw_empty || rd_queued || (slot_wait != '0);

  // ASSERTIONS
  `CAL_ASSERT(port_cw_no_overflow, !(cw_push_i && cw_full_o))
  `CAL_ASSERT(port_cw_fence_in_step, cw_fence_count == cw_count)
  `CAL_ASSERT(port_cw_behind_posted, (cw_pop && normal_i) |-> cw_clear)
  `CAL_ASSERT(port_grant_only_valid, issue_grant_i |-> issue_valid_o)
  `CAL_ASSERT(port_free_only_done,
              read_free |-> (state_q[read_free_slot] == SlotDone) && !write_q[read_free_slot])
  `CAL_ASSERT(port_alloc_only_free, issue_grant_i |-> state_q[alloc_idx] == SlotFree)
  `CAL_ASSERT(port_report_pending, report_busy_q |-> timeout_pending_q[report_slot_q])
  `CAL_COVER(port_cover_timeout, timeout_pending_d != timeout_pending_q)
  `CAL_COVER(port_cover_report_wait, report_loaded_q && cpl_err_valid)
  // A request is reported once out of its queue, after its grant and while the
  // port stays normal, and a slot waits for its request to leave before reuse
  `CAL_ASSERT(port_left_queued, left_valid && normal_i && $past(normal_i) |-> queued_q[left_slot])
  `CAL_ASSERT(port_taken_waits, (taken_q & ~slot_wait) == '0)
  `CAL_ASSERT(port_withdraw_waits, (withdraw_q & ~(slot_wait & queued_q)) == '0)
  `CAL_ASSERT(port_alloc_unqueued, issue_grant_i |-> !queued_q[alloc_idx])
  `CAL_COVER(port_cover_withdraw, withdraw_q != '0)

`ifndef SYNTHESIS
  // A sent request is timed out only with its fence open and no completion counted,
  // and then at once unless a completion is being written to its slot
  logic [NumSlots-1:0] timed_out;
  logic [NumSlots-1:0] release_due;
  logic [NumSlots-1:0] release_held;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      timed_out[s] = slot_wait[s] && timeout_pending_d[s] && !timeout_pending_q[s];
      release_due[s] = slot_wait[s] && normal_i && sent[s] && expired[s] && timeout_release[s] &&
          !(busy_valid && (busy_slot == SlotWidth'(s)));
      release_held[s] = slot_wait[s] && sent[s] && expired[s] && !timeout_release[s];
    end
  end

  `CAL_ASSERT(port_timeout_released, (timed_out & sent & ~timeout_release) == '0)
  `CAL_ASSERT(port_release_answered, ($past(release_due) & slot_wait) == '0)
  `CAL_COVER(port_cover_release_held, release_held != '0)
`endif

  // Tag ownership: a slot leaves free only by a grant, waits only after one,
  // and a completion closes only a waiting slot. The tag value given out is
  // never held back for a late completion.
  `CAL_ASSERT(port_finalize_waiting, finalize |-> state_q[final_slot] == SlotWait)
  `CAL_ASSERT(
      port_issue_not_quarantined,
      issue_grant_i |-> !quarantine_q[0][alloc_idx][gen_q[alloc_idx]] && !quarantine_q[1][alloc_idx][gen_q[alloc_idx]])
`ifndef SYNTHESIS
  logic [NumSlots-1:0] check_granted;
  logic [NumSlots-1:0] check_free;
  logic [NumSlots-1:0] check_wait;
  logic [NumSlots-1:0] check_stay_free_q;
  logic [NumSlots-1:0] check_no_wait_q;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      check_granted[s] = issue_grant_i && (alloc_idx == SlotWidth'(s));
      check_free[s] = (state_q[s] == SlotFree);
      check_wait[s] = (state_q[s] == SlotWait);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_stay_free_q <= '1;
      check_no_wait_q   <= '1;
    end else begin
      check_stay_free_q <= check_free & ~check_granted;
      check_no_wait_q   <= ~check_wait & ~check_granted;
    end
  end

  `CAL_ASSERT(port_busy_by_grant, (check_stay_free_q & ~check_free) == '0)
  `CAL_ASSERT(port_wait_by_grant, (check_no_wait_q & check_wait) == '0)
`endif

endmodule
