// One root port's tagged CPU requests: request queues, slots and tag values, completion reassembly.
`include "cal_assert.svh"

module cal_outb_port
  import cal_pkg::*;
  import cal_outb_pkg::*;
#(
    parameter int unsigned PortIndex = 0,
    parameter int unsigned NumSlots = 32,
    localparam int unsigned SlotWidth = $clog2(NumSlots),
    localparam int unsigned GenWidth = 8 - SlotWidth,
    localparam int unsigned NumGens = 1 << GenWidth,
    localparam int unsigned RamDepth = NumSlots * ChunkRows,
    localparam int unsigned RamAddrWidth = $clog2(RamDepth)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           normal_i,
    input  logic        [   TickWidth-1:0] tick_count_i,
    input  logic        [TimeoutWidth-1:0] timeout_i,
    input  logic                           epoch_flip_i,
    input  logic                           epoch_bank_i,
    // READ CHUNKS
    input  logic                           rq_push_i,
    input  treq_t                          rq_req_i,
    output logic                           rq_full_o,
    output logic                           rq_pop_o,
    output logic        [ TxnIdxWidth-1:0] rq_pop_txn_o,
    input  logic        [      RdTxns-1:0] rd_txn_err_i,
    // CONFIGURATION WRITES
    input  logic                           cw_push_i,
    input  treq_t                          cw_req_i,
    output logic                           cw_full_o,
    // ISSUE
    output logic                           issue_valid_o,
    output tlp_hdr_t                       issue_hdr_o,
    output logic                           issue_write_o,
    output logic        [            31:0] issue_wdata_o,
    output logic        [   SlotWidth-1:0] issue_slot_o,
    input  logic                           issue_grant_i,
    output logic                           alloc_valid_o,
    output logic        [   SlotWidth-1:0] alloc_slot_o,
    output logic        [ TxnIdxWidth-1:0] alloc_txn_o,
    input  logic                           sent_i,
    input  logic        [   SlotWidth-1:0] sent_slot_i,
    // COMPLETIONS
    input  logic                           cpl_valid_i,
    output logic                           cpl_ready_o,
    input  egr_beat_t                      cpl_i,
    // READ SLOTS
    output logic        [    NumSlots-1:0] slot_done_o,
    output result_t     [    NumSlots-1:0] slot_result_o,
    input  logic                           free_i,
    input  logic        [   SlotWidth-1:0] free_slot_i,
    input  logic                           ram_re_i,
    input  logic        [RamAddrWidth-1:0] ram_raddr_i,
    output logic        [   DataWidth-1:0] ram_rdata_o,
    // CONFIGURATION WRITE ANSWERS
    output logic                           wdone_valid_o,
    output logic        [ TxnIdxWidth-1:0] wdone_txn_o,
    output axi_resp_e                      wdone_resp_o,
    input  logic                           wdone_ack_i,
    // ERRORS
    output logic                           err_valid_o,
    output err_report_t                    err_o,
    input  logic                           err_ack_i
);

  typedef enum logic [1:0] {
    SlotFree = 2'd0,
    SlotWait = 2'd1,
    SlotDone = 2'd2
  } slot_state_e;

  typedef enum logic [1:0] {
    CplIdle = 2'd0,
    CplData = 2'd1,
    CplDrop = 2'd2,
    CplTail = 2'd3
  } cpl_state_e;

  // SLOT TABLE
  slot_state_e [NumSlots-1:0] state_q, state_d;
  logic [NumSlots-1:0][GenWidth-1:0] gen_q, gen_d;
  logic [NumSlots-1:0][TxnIdxWidth-1:0] txn_q, txn_d;
  logic [NumSlots-1:0] write_q, write_d;
  logic [NumSlots-1:0] cfg_q, cfg_d;
  logic [NumSlots-1:0] armed_q, armed_d;
  logic [NumSlots-1:0] due_q, due_d;
  logic [NumSlots-1:0][TickWidth-1:0] deadline_q, deadline_d;
  logic [NumSlots-1:0][4:0] next_dw_q, next_dw_d;
  logic [NumSlots-1:0][5:0] end_dw_q, end_dw_d;
  result_t [NumSlots-1:0] result_q, result_d;
  logic [1:0][NumSlots-1:0][NumGens-1:0] quarantine_q, quarantine_d;
  logic [NumSlots-1:0] timeout_pending_q, timeout_pending_d;

  // REQUEST QUEUES
  treq_t rq_head;
  treq_t cw_head;
  logic rq_empty;
  logic cw_empty;
  logic rq_pop;
  logic cw_pop;
  logic rq_drop;
  logic cw_abort;
  logic cw_sel;
  treq_t head;
  logic head_valid;
  // Occupancy is not needed, only full and empty
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(QueueDepth+1)-1:0] rq_count;
  logic [$clog2(CfgWrDepth+1)-1:0] cw_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cal_fifo #(
      .Width($bits(treq_t)),
      .Depth(QueueDepth)
  ) u_read_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (rq_push_i),
      .push_data_i(rq_req_i),
      .full_o     (rq_full_o),
      .pop_i      (rq_pop),
      .pop_data_o (rq_head),
      .empty_o    (rq_empty),
      .count_o    (rq_count)
  );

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

  // SLOT CHOICE
  logic [NumSlots-1:0] slot_free;
  logic slot_avail;
  logic [SlotWidth-1:0] alloc_idx;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      slot_free[s] = (state_q[s] == SlotFree) &&
          !quarantine_q[0][s][gen_q[s]] && !quarantine_q[1][s][gen_q[s]];
    end
    slot_avail = |slot_free;
    alloc_idx  = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (slot_free[s]) begin
        alloc_idx = SlotWidth'(s);
      end
    end
  end

  // ISSUE
  // Configuration writes go first, because they are few and each holds a write response.
  assign rq_drop = !rq_empty && (!normal_i || rd_txn_err_i[rq_head.txn]);
  assign cw_abort = !cw_empty && !normal_i;
  assign cw_sel = !cw_empty;
  assign head = cw_sel ? cw_head : rq_head;
  assign head_valid = normal_i && (cw_sel || (!rq_empty && !rd_txn_err_i[rq_head.txn]));

  always_comb begin
    issue_hdr_o = head.hdr;
    issue_hdr_o[1][15:8] = {gen_q[alloc_idx], alloc_idx};
  end
  assign issue_valid_o = head_valid && slot_avail;
  assign issue_write_o = head.write;
  assign issue_wdata_o = head.wdata;
  assign issue_slot_o = alloc_idx;

  assign alloc_valid_o = issue_grant_i && !cw_sel;
  assign alloc_slot_o = alloc_idx;
  assign alloc_txn_o = rq_head.txn;

  assign rq_pop = rq_drop || (issue_grant_i && !cw_sel);
  assign rq_pop_o = rq_pop;
  assign rq_pop_txn_o = rq_head.txn;

  // CONFIGURATION WRITE ANSWERS
  logic [NumSlots-1:0] write_done;
  logic write_done_any;
  logic [SlotWidth-1:0] write_done_idx;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      write_done[s] = (state_q[s] == SlotDone) && write_q[s];
    end
    write_done_any = |write_done;
    write_done_idx = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (write_done[s]) begin
        write_done_idx = SlotWidth'(s);
      end
    end
  end

  assign wdone_valid_o = write_done_any || cw_abort;
  assign wdone_txn_o = write_done_any ? txn_q[write_done_idx] : cw_head.txn;
  assign wdone_resp_o = write_done_any ? result_q[write_done_idx].resp : AxiRespSlvErr;
  assign cw_pop = (issue_grant_i && cw_sel) || (wdone_ack_i && !write_done_any && cw_abort);

  // COMPLETION HEADER
  cpl_state_e cpl_state_q;
  logic [SlotWidth-1:0] cpl_slot_q;
  logic [1:0] cpl_row_q;
  logic [2:0] cpl_lane_q;
  logic cpl_extra_q;
  logic cpl_final_q;
  logic [DataWidth-1:0] carry_q;

  // Only the fields that match a completion to its slot are read
  /* verilator lint_off UNUSEDSIGNAL */
  tlp_dw0_t c_dw0;
  tlp_cpl_dw1_t c_dw1;
  tlp_cpl_dw2_t c_dw2;
  /* verilator lint_on UNUSEDSIGNAL */
  tlp_fmt_type_e c_type;
  logic [SlotWidth-1:0] c_slot;
  logic [GenWidth-1:0] c_gen;
  logic c_has_data;
  logic [4:0] c_lower_dw;
  logic [2:0] c_lane;
  logic [10:0] c_span_end;
  logic c_sc;
  logic c_slot_ok;
  logic c_data_ok;
  logic c_match;
  logic c_completes;
  logic c_extra;
  logic c_write_data;
  result_t c_result;
  logic sop_cycle;
  logic unexpected;
  logic unexp_valid_q;
  tlp_hdr_t unexp_hdr_q;

  assign c_dw0 = tlp_dw0_t'(cpl_i.hdr[0]);
  assign c_dw1 = tlp_cpl_dw1_t'(cpl_i.hdr[1]);
  assign c_dw2 = tlp_cpl_dw2_t'(cpl_i.hdr[2]);
  assign c_type = hdr_fmt_type(cpl_i.hdr);
  assign c_slot = c_dw2.tag[SlotWidth-1:0];
  assign c_gen = c_dw2.tag[7:SlotWidth];
  assign c_has_data = (c_type == TlpCplD);
  assign c_lower_dw = c_dw2.lower_addr[6:2];
  assign c_lane = c_dw2.lower_addr[4:2];
  assign c_span_end = 11'(c_lower_dw) + 11'(c_dw0.length);
  assign c_sc = (c_dw1.status == CplSc);
  assign c_slot_ok = ((c_type == TlpCpl) || (c_type == TlpCplD)) && !c_dw0.tag9 && !c_dw0.tag8 &&
      (state_q[c_slot] == SlotWait) && (gen_q[c_slot] == c_gen);

  always_comb begin
    c_data_ok = 1'b1;
    if (c_sc) begin
      if (cfg_q[c_slot]) begin
        c_data_ok = write_q[c_slot] ? !c_has_data : (c_has_data && (c_dw0.length == 10'd1));
      end else begin
        c_data_ok = c_has_data && (c_dw0.length != '0) && (c_lower_dw == next_dw_q[c_slot]) &&
            (c_span_end <= 11'(end_dw_q[c_slot])) &&
            ((c_span_end == 11'(end_dw_q[c_slot])) || (c_span_end[2:0] == 3'd0));
      end
    end
  end

  // Every completion but a memory read's partial one closes the slot.
  assign c_completes = !c_sc || cfg_q[c_slot] || (c_span_end == 11'(end_dw_q[c_slot]));
  assign c_match = c_slot_ok && c_data_ok;
  assign c_write_data = c_sc && c_has_data;
  assign c_extra = !cfg_q[c_slot] &&
      (((11'(c_lane) + 11'(c_dw0.length) + 11'd7) >> 3) != ((11'(c_dw0.length) + 11'd7) >> 3));

  always_comb begin
    c_result.resp = AxiRespOkay;
    c_result.ones = 1'b0;
    if (!c_sc) begin
      c_result.ones = 1'b1;
      if (!(cfg_q[c_slot] && ((c_dw1.status == CplUr) || (c_dw1.status == CplCrs)))) begin
        c_result.resp = AxiRespSlvErr;
      end
    end
  end

  assign sop_cycle  = cpl_valid_i && (cpl_state_q == CplIdle) && normal_i && cpl_i.sop;
  assign unexpected = sop_cycle && !c_match;

  always_comb begin
    cpl_ready_o = 1'b1;
    if (normal_i) begin
      if (cpl_state_q == CplTail) begin
        cpl_ready_o = 1'b0;
      end else if (unexpected && unexp_valid_q) begin
        cpl_ready_o = 1'b0;
      end
    end
  end

  // REASSEMBLY WRITE
  logic [2:0] write_lane;
  logic [DataWidth-1:0] rotated;
  logic ram_we;
  logic [RamAddrWidth-1:0] ram_waddr;
  logic [DataWidth-1:0] ram_wdata;
  logic cpl_take;
  logic finalize;
  logic [SlotWidth-1:0] final_slot;
  result_t final_result;

  assign cpl_take   = cpl_valid_i && cpl_ready_o;
  assign write_lane = (cpl_state_q == CplIdle) ? c_lane : cpl_lane_q;

  always_comb begin
    for (int unsigned lane = 0; lane < BeatDwords; lane++) begin
      rotated[32*lane+:32] = cpl_i.data[32*((lane+BeatDwords-32'(write_lane))%BeatDwords)+:32];
    end
  end

  always_comb begin
    ram_we = 1'b0;
    ram_waddr = {cpl_slot_q, cpl_row_q};
    ram_wdata = rotated;
    finalize = 1'b0;
    final_slot = cpl_slot_q;
    final_result = '{resp: AxiRespOkay, ones: 1'b0};
    if (normal_i) begin
      unique case (cpl_state_q)
        CplIdle: begin
          final_slot   = c_slot;
          final_result = c_result;
          if (cpl_take && cpl_i.sop && c_match) begin
            if (c_write_data) begin
              ram_we = 1'b1;
              ram_waddr = {c_slot, (cfg_q[c_slot] ? 2'd0 : c_dw2.lower_addr[6:5])};
              if (cfg_q[c_slot]) begin
                ram_wdata = {BeatDwords{cpl_i.data[31:0]}};
              end
              finalize = cpl_i.eop && !c_extra && c_completes;
            end else begin
              finalize = 1'b1;
            end
          end
        end
        CplData: begin
          if (cpl_take) begin
            ram_we = 1'b1;
            for (int unsigned lane = 0; lane < BeatDwords; lane++) begin
              if (lane < 32'(cpl_lane_q)) begin
                ram_wdata[32*lane+:32] = carry_q[32*lane+:32];
              end
            end
            finalize = cpl_i.eop && !cpl_extra_q && cpl_final_q;
          end
        end
        CplTail: begin
          ram_we = 1'b1;
          ram_wdata = carry_q;
          finalize = cpl_final_q;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_state_q <= CplIdle;
      cpl_slot_q  <= '0;
      cpl_row_q   <= '0;
      cpl_lane_q  <= '0;
      cpl_extra_q <= 1'b0;
      cpl_final_q <= 1'b0;
    end else if (!normal_i) begin
      // Drop the rest of a TLP cut by the flush
      if (cpl_take) begin
        cpl_state_q <= cpl_i.eop ? CplIdle : CplDrop;
      end else if ((cpl_state_q == CplData) || (cpl_state_q == CplDrop)) begin
        cpl_state_q <= CplDrop;
      end else begin
        cpl_state_q <= CplIdle;
      end
    end else begin
      unique case (cpl_state_q)
        CplIdle: begin
          if (cpl_take) begin
            cpl_slot_q  <= c_slot;
            cpl_row_q   <= c_dw2.lower_addr[6:5] + 2'd1;
            cpl_lane_q  <= c_lane;
            cpl_extra_q <= c_extra;
            cpl_final_q <= c_completes;
            if (!cpl_i.sop || !c_match || !c_write_data) begin
              cpl_state_q <= cpl_i.eop ? CplIdle : CplDrop;
            end else if (!cpl_i.eop) begin
              cpl_state_q <= CplData;
            end else if (c_extra) begin
              cpl_state_q <= CplTail;
            end
          end
        end
        CplData: begin
          if (cpl_take) begin
            cpl_row_q <= cpl_row_q + 2'd1;
            if (cpl_i.eop) begin
              cpl_state_q <= cpl_extra_q ? CplTail : CplIdle;
            end
          end
        end
        CplTail: cpl_state_q <= CplIdle;
        CplDrop: begin
          if (cpl_take && cpl_i.eop) begin
            cpl_state_q <= CplIdle;
          end
        end
        default: cpl_state_q <= CplIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_take) begin
      carry_q <= rotated;
    end
  end

  cal_ram_1r1w #(
      .Width(DataWidth),
      .Depth(RamDepth)
  ) u_reassembly (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re_i),
      .raddr_i(ram_raddr_i),
      .rdata_o(ram_rdata_o)
  );

  // Timeouts of the slot a completion is being written to wait for its end.
  logic busy_valid;
  logic [SlotWidth-1:0] busy_slot;

  assign busy_valid = (normal_i && ((cpl_state_q == CplData) || (cpl_state_q == CplTail))) ||
      (sop_cycle && c_match);
  assign busy_slot = (cpl_state_q == CplIdle) ? c_slot : cpl_slot_q;

  // SLOT UPDATE
  logic [TickWidth-1:0] new_deadline;
  assign new_deadline = tick_count_i + TickWidth'(timeout_i) + TickWidth'(1);

  always_comb begin
    state_d = state_q;
    gen_d = gen_q;
    txn_d = txn_q;
    write_d = write_q;
    cfg_d = cfg_q;
    armed_d = armed_q;
    due_d = due_q;
    deadline_d = deadline_q;
    next_dw_d = next_dw_q;
    end_dw_d = end_dw_q;
    result_d = result_q;
    quarantine_d = quarantine_q;
    timeout_pending_d = timeout_pending_q;

    if (epoch_flip_i) begin
      quarantine_d[!epoch_bank_i] = '0;
    end

    for (int unsigned s = 0; s < NumSlots; s++) begin
      logic hit_deadline;
      hit_deadline = armed_q[s] && (tick_count_i == deadline_q[s]);
      if (state_q[s] == SlotWait) begin
        if (!normal_i) begin
          state_d[s] = SlotDone;
          result_d[s] = '{resp: AxiRespSlvErr, ones: 1'b1};
          quarantine_d[epoch_bank_i][s][gen_q[s]] = 1'b1;
          gen_d[s] = gen_q[s] + 1'b1;
        end else if ((due_q[s] || hit_deadline) && !(busy_valid && (busy_slot == SlotWidth'(s))))
            begin
          state_d[s] = SlotDone;
          result_d[s] = '{resp: AxiRespSlvErr, ones: 1'b1};
          quarantine_d[epoch_bank_i][s][gen_q[s]] = 1'b1;
          gen_d[s] = gen_q[s] + 1'b1;
          timeout_pending_d[s] = 1'b1;
        end else if (hit_deadline) begin
          due_d[s] = 1'b1;
        end
      end
    end

    // Sent to the egress queue
    if (sent_i && (state_q[sent_slot_i] == SlotWait) && !armed_q[sent_slot_i]) begin
      armed_d[sent_slot_i] = 1'b1;
      deadline_d[sent_slot_i] = new_deadline;
    end

    // Completion accepted
    if (sop_cycle && c_match && cpl_ready_o && !cfg_q[c_slot]) begin
      next_dw_d[c_slot] = c_span_end[4:0];
    end
    if (finalize) begin
      state_d[final_slot]  = SlotDone;
      result_d[final_slot] = final_result;
    end

    // Answered
    if (free_i) begin
      state_d[free_slot_i] = SlotFree;
    end
    if (wdone_ack_i && write_done_any) begin
      state_d[write_done_idx] = SlotFree;
    end
    if (err_ack_i && !unexp_valid_q) begin
      for (int s = NumSlots - 1; s >= 0; s--) begin
        if (timeout_pending_q[s] && (timeout_pending_q & ((NumSlots'(1) << s) - 1'b1)) == '0) begin
          timeout_pending_d[s] = 1'b0;
        end
      end
    end

    // Issued
    if (issue_grant_i) begin
      state_d[alloc_idx] = SlotWait;
      txn_d[alloc_idx] = head.txn;
      write_d[alloc_idx] = head.write;
      cfg_d[alloc_idx] = head.cfg;
      armed_d[alloc_idx] = 1'b0;
      due_d[alloc_idx] = 1'b0;
      next_dw_d[alloc_idx] = head.start_dw;
      end_dw_d[alloc_idx] = head.end_dw;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: SlotFree};
      gen_q <= '0;
      txn_q <= '0;
      write_q <= '0;
      cfg_q <= '0;
      armed_q <= '0;
      due_q <= '0;
      deadline_q <= '0;
      next_dw_q <= '0;
      end_dw_q <= '0;
      result_q <= '0;
      quarantine_q <= '0;
      timeout_pending_q <= '0;
    end else begin
      state_q <= state_d;
      gen_q <= gen_d;
      txn_q <= txn_d;
      write_q <= write_d;
      cfg_q <= cfg_d;
      armed_q <= armed_d;
      due_q <= due_d;
      deadline_q <= deadline_d;
      next_dw_q <= next_dw_d;
      end_dw_q <= end_dw_d;
      result_q <= result_d;
      quarantine_q <= quarantine_d;
      timeout_pending_q <= timeout_pending_d;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      slot_done_o[s] = (state_q[s] == SlotDone);
    end
  end
  assign slot_result_o = result_q;

  // ERROR REPORTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unexp_valid_q <= 1'b0;
      unexp_hdr_q   <= '0;
    end else begin
      if (err_ack_i && unexp_valid_q) begin
        unexp_valid_q <= 1'b0;
      end
      if (unexpected && cpl_take) begin
        unexp_valid_q <= 1'b1;
        unexp_hdr_q   <= cpl_i.hdr;
      end
    end
  end

  assign err_valid_o = unexp_valid_q || (timeout_pending_q != '0);
  always_comb begin
    err_o = '0;
    err_o.valid = err_valid_o;
    err_o.port = PortIdxWidth'(PortIndex);
    if (unexp_valid_q) begin
      err_o.err = ErrUnexpCpl;
      err_o.has_hdr = 1'b1;
      err_o.hdr = unexp_hdr_q;
    end else begin
      err_o.err = ErrCplTimeout;
    end
  end

  // ASSERTIONS
  `CAL_ASSERT(port_rq_no_overflow, !(rq_push_i && rq_full_o))
  `CAL_ASSERT(port_cw_no_overflow, !(cw_push_i && cw_full_o))
  `CAL_ASSERT(port_grant_only_valid, issue_grant_i |-> issue_valid_o)
  `CAL_ASSERT(port_free_only_done,
              free_i |-> (state_q[free_slot_i] == SlotDone) && !write_q[free_slot_i])
  `CAL_ASSERT(port_alloc_only_free, issue_grant_i |-> state_q[alloc_idx] == SlotFree)
  `CAL_ASSERT(port_unexp_no_loss, (unexpected && cpl_take) |-> !unexp_valid_q || err_ack_i)
  `CAL_ASSERT_HANDSHAKE(port_cpl_handshake, cpl_valid_i, cpl_ready_o, cpl_i)
  `CAL_COVER(port_cover_timeout, timeout_pending_d != timeout_pending_q)
  `CAL_COVER(port_cover_tail, cpl_state_q == CplTail)

endmodule
