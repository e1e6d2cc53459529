// Completions of one root port's CPU requests: tag match, checks and the reassembly RAM.
`include "cal_assert.svh"

module cal_outb_cpl
  import cal_pkg::*;
  import cal_outb_pkg::*;
#(
    parameter int unsigned NumSlots = 32,
    localparam int unsigned SlotWidth = $clog2(NumSlots),
    localparam int unsigned GenWidth = 8 - SlotWidth,
    localparam int unsigned RamDepth = NumSlots * ChunkRows,
    localparam int unsigned RamAddrWidth = $clog2(RamDepth)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       normal_i,
    // SLOTS
    input  logic      [    NumSlots-1:0]               slot_wait_i,
    input  logic      [    NumSlots-1:0][GenWidth-1:0] slot_gen_i,
    input  logic      [    NumSlots-1:0]               slot_cfg_i,
    input  logic      [    NumSlots-1:0]               slot_write_i,
    input  logic      [    NumSlots-1:0][         4:0] slot_next_dw_i,
    input  logic      [    NumSlots-1:0][         5:0] slot_end_dw_i,
    // COMPLETIONS
    input  logic                                       cpl_valid_i,
    output logic                                       cpl_ready_o,
    input  egr_beat_t                                  cpl_i,
    // SLOT UPDATES
    output logic                                       progress_o,
    output logic      [   SlotWidth-1:0]               progress_slot_o,
    output logic      [             4:0]               progress_dw_o,
    output logic                                       finalize_o,
    output logic      [   SlotWidth-1:0]               final_slot_o,
    output result_t                                    final_result_o,
    output logic                                       busy_valid_o,
    output logic      [   SlotWidth-1:0]               busy_slot_o,
    output logic                                       checked_o,
    output logic      [   SlotWidth-1:0]               checked_slot_o,
    // REASSEMBLY READ
    input  logic                                       ram_re_i,
    input  logic      [RamAddrWidth-1:0]               ram_raddr_i,
    output logic      [   DataWidth-1:0]               ram_rdata_o,
    // ERRORS
    output logic                                       err_valid_o,
    output err_type_e                                  err_type_o,
    output tlp_hdr_t                                   err_hdr_o
);

  typedef enum logic [1:0] {
    CplIdle = 2'd0,
    CplData = 2'd1,
    CplDrop = 2'd2,
    CplTail = 2'd3
  } cpl_state_e;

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
  logic c_abort;
  logic c_cfg_crs;
  logic c_slot_ok;
  logic c_data_ok;
  logic c_match;
  logic c_completes;
  logic c_extra;
  logic c_write_data;
  result_t c_result;
  logic sop_cycle;
  logic unexpected;
  logic status_error;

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
  assign c_abort = (c_dw1.status == CplCa);
  assign c_cfg_crs = (c_dw1.status == CplCrs) && slot_cfg_i[c_slot];
  assign c_slot_ok = ((c_type == TlpCpl) || (c_type == TlpCplD)) && !c_dw0.tag9 && !c_dw0.tag8 &&
      slot_wait_i[c_slot] && (slot_gen_i[c_slot] == c_gen);

  always_comb begin
    c_data_ok = 1'b1;
    if (c_sc) begin
      if (slot_cfg_i[c_slot]) begin
        c_data_ok = slot_write_i[c_slot] ? !c_has_data : (c_has_data && (c_dw0.length == 10'd1));
      end else begin
        c_data_ok = c_has_data && (c_dw0.length != '0) &&
            (c_lower_dw == slot_next_dw_i[c_slot]) &&
            (c_span_end <= 11'(slot_end_dw_i[c_slot])) &&
            ((c_span_end == 11'(slot_end_dw_i[c_slot])) || (c_span_end[2:0] == 3'd0));
      end
    end
  end

  // Every completion but a memory read's partial one closes the slot.
  assign c_completes = !c_sc || slot_cfg_i[c_slot] || (c_span_end == 11'(slot_end_dw_i[c_slot]));
  assign c_match = c_slot_ok && c_data_ok;
  assign c_write_data = c_sc && c_has_data;
  assign c_extra = !slot_cfg_i[c_slot] &&
      (((11'(c_lane) + 11'(c_dw0.length) + 11'd7) >> 3) != ((11'(c_dw0.length) + 11'd7) >> 3));

  // A reserved status is handled as UR, and so is CRS to a memory read, which only a
  // configuration request may get.
  always_comb begin
    c_result.resp = AxiRespOkay;
    c_result.ones = 1'b0;
    if (!c_sc) begin
      c_result.ones = 1'b1;
      if (!slot_cfg_i[c_slot] || c_abort) begin
        c_result.resp = AxiRespSlvErr;
      end
    end
  end

  assign sop_cycle = cpl_valid_i && (cpl_state_q == CplIdle) && normal_i && cpl_i.sop;
  assign unexpected = sop_cycle && !c_match;
  assign status_error = sop_cycle && c_match && !c_sc && !c_cfg_crs;

  assign cpl_ready_o = !(normal_i && (cpl_state_q == CplTail));

  // REASSEMBLY WRITE
  logic [2:0] write_lane;
  logic [DataWidth-1:0] rotated;
  logic ram_we;
  logic [RamAddrWidth-1:0] ram_waddr;
  logic [DataWidth-1:0] ram_wdata;
  logic cpl_take;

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
    finalize_o = 1'b0;
    final_slot_o = cpl_slot_q;
    final_result_o = '{resp: AxiRespOkay, ones: 1'b0};
    if (normal_i) begin
      unique case (cpl_state_q)
        CplIdle: begin
          final_slot_o   = c_slot;
          final_result_o = c_result;
          if (cpl_take && cpl_i.sop && c_match) begin
            if (c_write_data) begin
              ram_we = 1'b1;
              ram_waddr = {c_slot, (slot_cfg_i[c_slot] ? 2'd0 : c_dw2.lower_addr[6:5])};
              if (slot_cfg_i[c_slot]) begin
                ram_wdata = {BeatDwords{cpl_i.data[31:0]}};
              end
              finalize_o = cpl_i.eop && !c_extra && c_completes;
            end else begin
              finalize_o = 1'b1;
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
            finalize_o = cpl_i.eop && !cpl_extra_q && cpl_final_q;
          end
        end
        CplTail: begin
          ram_we = 1'b1;
          ram_wdata = carry_q;
          finalize_o = cpl_final_q;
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

  // SLOT UPDATES
  assign progress_o = sop_cycle && c_match && cpl_take && !slot_cfg_i[c_slot];
  assign progress_slot_o = c_slot;
  assign progress_dw_o = c_span_end[4:0];

  // Timeouts of the slot a completion is being written to wait for its end.
  assign busy_valid_o = (normal_i && ((cpl_state_q == CplData) || (cpl_state_q == CplTail))) ||
      (sop_cycle && c_match);
  assign busy_slot_o = (cpl_state_q == CplIdle) ? c_slot : cpl_slot_q;

  // A completion that fails its data checks is still taken off its slot's count
  assign checked_o = sop_cycle && c_slot_ok;
  assign checked_slot_o = c_slot;

  // ERRORS
  assign err_valid_o = (unexpected || status_error) && cpl_take;
  assign err_type_o = unexpected ? ErrUnexpCpl : (c_abort ? ErrCplAbort : ErrCplUr);
  assign err_hdr_o = cpl_i.hdr;

  // ASSERTIONS
  `CAL_ASSERT_HANDSHAKE(cpl_handshake, cpl_valid_i, cpl_ready_o, cpl_i)
  `CAL_ASSERT(cpl_checked_taken, checked_o |-> cpl_take)
  `CAL_ASSERT(cpl_no_write_when_flushed, ram_we |-> normal_i)
  `CAL_COVER(cpl_cover_tail, cpl_state_q == CplTail)
  `CAL_COVER(cpl_cover_status_error, err_valid_o && !unexpected)

endmodule
