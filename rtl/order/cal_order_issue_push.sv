// Per-port TLP push engine: streams one queue entry to an egress queue or to the CPU path.
`include "cal_assert.svh"

module cal_order_issue_push
  import cal_pkg::*;
#(
    parameter int unsigned PortIndex = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Command from the class handlers
    input logic cmd_valid_i,
    output logic cmd_ready_o,
    input logic cmd_cpu_i,  // to the CPU path, else to an egress queue
    input tlp_class_e cmd_cls_i,
    input logic [PortIdxWidth-1:0] cmd_dest_i,
    input tlp_hdr_t cmd_hdr_i,
    input logic cmd_cpl_ram_i,  // payload in the completion RAM
    input logic [RxDataPtrWidth-1:0] cmd_ptr_i,
    output logic read_done_o,  // last payload read issued, and a held start beat taken
    input logic others_wait_i,  // another class handler asks for the engine
    output logic withdraw_o,  // a held command was handed back unsent

    // Receive data RAMs
    output rx_data_rd_t                 p_rd_o,
    input  logic                        p_rd_grant_i,
    input  logic        [DataWidth-1:0] p_data_i,
    output rx_cpl_rd_t                  cpl_rd_o,
    input  logic        [DataWidth-1:0] cpl_data_i,

    // Outputs
    output logic      push_valid_o,
    input  logic      push_ready_i,
    input  logic      push_full_i,   // the offered start beat does not fit its queue
    output egr_beat_t push_o,
    output logic      cpu_valid_o,
    input  logic      cpu_ready_i,
    output egr_beat_t cpu_o
);

  localparam int unsigned LaneWidth = $clog2(BeatDwords);
  localparam int unsigned DwCountWidth = LengthWidth + 1;
  localparam int unsigned BeatCountWidth = DwCountWidth - LaneWidth + 1;
  localparam int unsigned OutDepth = 3;

  typedef struct packed {
    logic      cpu;
    logic      held;  // beat of a completion that may be handed back
    egr_beat_t beat;
  } out_entry_t;

  typedef struct packed {
    logic                    cpu;
    logic                    held;
    logic                    cpl_ram;
    logic                    read;
    tlp_class_e              cls;
    logic [PortIdxWidth-1:0] dest;
    logic                    sop;
    logic                    eop;
    logic [BeatDwords-1:0]   dw_valid;
    tlp_hdr_t                hdr;
  } step_t;

  // COMMAND
  logic active_q;
  logic cpu_q;
  tlp_class_e cls_q;
  logic [PortIdxWidth-1:0] dest_q;
  tlp_hdr_t hdr_q;
  logic cpl_ram_q;
  logic [RxDataPtrWidth-1:0] ptr_q;
  logic [BeatCountWidth-1:0] beats_q;
  logic [DwCountWidth-1:0] dwords_q;
  logic [BeatCountWidth-1:0] beat_q;
  logic [DwCountWidth-1:0] cmd_dwords;
  logic cmd_load;
  logic cmd_held;
  logic cmd_data;
  logic held_q;  // the command's start beat is not yet taken
  logic held_read_q;  // its last read was issued before that
  logic held_taken;
  logic withdraw;

  // A completion or a request without data to an egress queue is held until
  // its start beat is taken, so that it can be handed back when its queue has
  // no room. No other command is loaded meanwhile, so the output queue holds
  // nothing else behind it. A request with data streams the posted RAM and is
  // never held.
  assign cmd_ready_o = !active_q && !held_q;
  assign cmd_load = cmd_valid_i && cmd_ready_o;
  assign cmd_data = hdr_has_data(cmd_hdr_i);
  assign cmd_held = !cmd_cpu_i
      && ((cmd_cls_i == ClassCpl) || ((cmd_cls_i == ClassNonPosted) && !cmd_data));
  assign cmd_dwords = !hdr_has_data(
      cmd_hdr_i
  ) ? '0 : (cmd_hdr_i[0][LengthWidth-1:0] == '0) ? DwCountWidth'(1024) :
      DwCountWidth'(cmd_hdr_i[0][LengthWidth-1:0]);

  // CURRENT COMMAND
  // A command takes its first step in the cycle it is loaded, so one-beat TLPs
  // leave at one a cycle while the class handlers pop on read_done_o.
  logic cur_cpu;
  logic cur_held;
  tlp_class_e cur_cls;
  logic [PortIdxWidth-1:0] cur_dest;
  tlp_hdr_t cur_hdr;
  logic cur_cpl_ram;
  logic [RxDataPtrWidth-1:0] cur_ptr;
  logic [BeatCountWidth-1:0] cur_beats;
  logic [DwCountWidth-1:0] cur_dwords;
  logic [BeatCountWidth-1:0] cur_beat;
  logic [BeatCountWidth-1:0] cmd_beats;

  assign cmd_beats = BeatCountWidth'((cmd_dwords + DwCountWidth'(BeatDwords - 1)) >> LaneWidth);
  assign cur_cpu = cmd_load ? cmd_cpu_i : cpu_q;
  assign cur_held = cmd_load ? cmd_held : held_q;
  assign cur_cls = cmd_load ? cmd_cls_i : cls_q;
  assign cur_dest = cmd_load ? cmd_dest_i : dest_q;
  assign cur_hdr = cmd_load ? cmd_hdr_i : hdr_q;
  assign cur_cpl_ram = cmd_load ? cmd_cpl_ram_i : cpl_ram_q;
  assign cur_ptr = cmd_load ? cmd_ptr_i : ptr_q;
  assign cur_beats = cmd_load ? cmd_beats : beats_q;
  assign cur_dwords = cmd_load ? cmd_dwords : dwords_q;
  assign cur_beat = cmd_load ? '0 : beat_q;

  // STEP ISSUE
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic out_full;
  logic step_valid_q;
  step_t step_q;
  step_t step_d;
  logic ram_free;
  logic step_go;
  logic last_step;
  logic [DwCountWidth-1:0] left;

  assign ram_free = cur_cpl_ram || p_rd_grant_i;
  // A step issued in a hand-back cycle is dropped with the rest, which keeps the
  // egress fit check off the RAM read enable
  assign step_go = (active_q || cmd_load) && ram_free
      && ((32'(out_count) + 32'(step_valid_q)) < OutDepth);
  assign last_step = (cur_beats == '0) || (cur_beat == cur_beats - 1'b1);
  assign left = cur_dwords - DwCountWidth'({cur_beat, {LaneWidth{1'b0}}});

  always_comb begin
    step_d.cpu = cur_cpu;
    step_d.held = cur_held;
    step_d.cpl_ram = cur_cpl_ram;
    step_d.read = (cur_beats != '0);
    step_d.cls = cur_cls;
    step_d.dest = cur_dest;
    step_d.sop = (cur_beat == '0);
    step_d.eop = last_step;
    step_d.hdr = cur_hdr;
    step_d.dw_valid = '0;
    for (int unsigned lane = 0; lane < BeatDwords; lane++) begin
      step_d.dw_valid[lane] = (cur_beats != '0) && (DwCountWidth'(lane) < left);
    end
  end

  assign p_rd_o.en = step_go && step_d.read && !cur_cpl_ram;
  assign p_rd_o.addr = cur_ptr + RxDataPtrWidth'(cur_beat);
  assign cpl_rd_o.en = step_go && step_d.read && cur_cpl_ram;
  assign cpl_rd_o.addr = cur_ptr;
  assign cpl_rd_o.follow = (cur_beat != '0);
  assign read_done_o = (step_go && last_step && !cur_held) || ((held_read_q || (step_go && last_step))
      && held_taken);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      beat_q <= '0;
      step_valid_q <= 1'b0;
      cpu_q <= 1'b0;
      cls_q <= ClassPosted;
      dest_q <= '0;
      hdr_q <= '0;
      cpl_ram_q <= 1'b0;
      ptr_q <= '0;
      beats_q <= '0;
      dwords_q <= '0;
    end else if (withdraw) begin
      active_q <= 1'b0;
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= step_go;
      if (cmd_load) begin
        active_q <= !(step_go && last_step);
        beat_q <= BeatCountWidth'(step_go);
        cpu_q <= cmd_cpu_i;
        cls_q <= cmd_cls_i;
        dest_q <= cmd_dest_i;
        hdr_q <= cmd_hdr_i;
        cpl_ram_q <= cmd_cpl_ram_i;
        ptr_q <= cmd_ptr_i;
        dwords_q <= cmd_dwords;
        beats_q <= cmd_beats;
      end else if (step_go) begin
        beat_q <= beat_q + 1'b1;
        if (last_step) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_go) begin
      step_q <= step_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      held_read_q <= 1'b0;
    end else if (withdraw || held_taken) begin
      held_q <= 1'b0;
      held_read_q <= 1'b0;
    end else begin
      if (cmd_load) begin
        held_q <= cmd_held;
      end
      if (step_go && last_step && cur_held) begin
        held_read_q <= 1'b1;
      end
    end
  end

  // OUTPUT QUEUE
  out_entry_t out_push;
  out_entry_t out_head;
  logic out_empty;
  logic out_pop;

  always_comb begin
    out_push.cpu = step_q.cpu;
    out_push.held = step_q.held;
    out_push.beat.dest_port = step_q.cpu ? PortIdxWidth'(PortIndex) : step_q.dest;
    out_push.beat.cls = step_q.cls;
    out_push.beat.sop = step_q.sop;
    out_push.beat.eop = step_q.eop;
    out_push.beat.dw_valid = step_q.dw_valid;
    out_push.beat.hdr = step_q.hdr;
    out_push.beat.data = !step_q.read ? '0 : step_q.cpl_ram ? cpl_data_i : p_data_i;
  end

  cal_fifo #(
      .Width($bits(out_entry_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (withdraw),
      .push_i     (step_valid_q && !withdraw),
      .push_data_i(out_push),
      .full_o     (out_full),
      .pop_i      (out_pop),
      .pop_data_o (out_head),
      .empty_o    (out_empty),
      .count_o    (out_count)
  );

  assign push_valid_o = !out_empty && !out_head.cpu;
  assign cpu_valid_o = !out_empty && out_head.cpu;
  assign push_o = out_head.beat;
  assign cpu_o = out_head.beat;
  assign out_pop = (push_valid_o && push_ready_i) || (cpu_valid_o && cpu_ready_i);

  // HAND-BACK
  // Only the held command's own start beat at the head is handed back, and only
  // while another TLP waits, so a command alone keeps its offer.
  assign held_taken = held_q && push_valid_o && push_ready_i && out_head.held && push_o.sop;
  assign withdraw = held_q && push_valid_o && !push_ready_i && push_full_i && out_head.held
      && push_o.sop && others_wait_i;
  assign withdraw_o = withdraw;

  // ASSERTIONS
  `CAL_ASSERT(push_no_overflow, !(step_valid_q && out_full))
  `CAL_ASSERT(push_handshake,
              push_valid_o && !push_ready_i && !withdraw |=> push_valid_o && $stable(push_o))
  `CAL_ASSERT(
      push_withdraw_start,
      withdraw |-> push_o.sop && (push_o.cls inside {ClassCpl, ClassNonPosted}) && !out_head.cpu)
  `CAL_ASSERT(push_held_no_load, held_q |-> !cmd_load)
  `CAL_ASSERT_HANDSHAKE(cpu_handshake, cpu_valid_o, cpu_ready_i, cpu_o)
  `CAL_ASSERT(push_one_ram, !(p_rd_o.en && cpl_rd_o.en))
  `CAL_ASSERT(push_load_idle, cmd_load |-> !active_q)

endmodule
