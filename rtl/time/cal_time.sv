// Cycle counter, 250 ns tick, nanosecond read-out and event log.
`include "cal_assert.svh"

module cal_time
  import cal_pkg::*;
#(
    parameter build_e Build = BuildLarge,
    localparam int unsigned NumPorts = build_ports(Build)
) (
    input logic clk_i,
    input logic rst_ni,
    input port_event_t [NumPorts-1:0] port_event_i,
    input event_t msi_event_i,
    output logic div_valid_o,
    output logic [63:0] div_cycles_o,
    input logic div_valid_i,
    input logic [66:0] div_ns_i,
    output logic tick_250ns_o,
    input regbus_req_t reg_req_i,
    output regbus_rsp_t reg_rsp_o,
    output logic irq_event_o
);

  localparam int unsigned TickCycles = 90;  // 250 ns at 360 MHz
  localparam int unsigned LogDepth = 64;
  localparam int unsigned LogCountWidth = $clog2(LogDepth + 1);
  localparam int unsigned NsWidth = 67;
  localparam int unsigned LostWidth = 16;
  localparam int unsigned LogLostWidth = $clog2(NumPorts * NumErrTypes + NumPorts + 2);
  localparam logic [3:0] RegionTime = 4'h4;

  // REGISTER OFFSETS
  localparam logic [11:0] OffCtrl = 12'h000;
  localparam logic [11:0] OffCycleLo = 12'h008;
  localparam logic [11:0] OffCycleHi = 12'h00C;
  localparam logic [11:0] OffSampleCycleLo = 12'h010;
  localparam logic [11:0] OffSampleCycleHi = 12'h014;
  localparam logic [11:0] OffSampleNsLo = 12'h018;
  localparam logic [11:0] OffSampleNsMid = 12'h01C;
  localparam logic [11:0] OffSampleNsHi = 12'h020;
  localparam logic [11:0] OffEventCtrl = 12'h030;
  localparam logic [11:0] OffEventStatus = 12'h034;
  localparam logic [11:0] OffEventLost = 12'h038;
  localparam logic [11:0] OffEventPop = 12'h03C;
  localparam logic [11:0] OffEventInfo = 12'h040;
  localparam logic [11:0] OffEventNsLo = 12'h044;
  localparam logic [11:0] OffEventNsMid = 12'h048;
  localparam logic [11:0] OffEventNsHi = 12'h04C;
  localparam logic [11:0] OffEventCycleLo = 12'h050;
  localparam logic [11:0] OffEventCycleHi = 12'h054;

  // REGISTER ACCESS DECODE
  logic reg_hit;
  logic reg_write;
  logic reg_read;
  logic [11:0] reg_offset;

  assign reg_hit = reg_req_i.valid && (reg_req_i.addr[15:12] == RegionTime);
  assign reg_write = reg_hit && reg_req_i.write;
  assign reg_read = reg_hit && !reg_req_i.write;
  assign reg_offset = {reg_req_i.addr[11:2], 2'b00};

  function automatic logic [31:0] byte_merge(logic [31:0] old_value, logic [31:0] new_value,
                                             logic [3:0] strb);
    logic [31:0] result;
    for (int unsigned lane = 0; lane < 4; lane++) begin
      result[lane*8+:8] = strb[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
    end
    return result;
  endfunction

  // CYCLE COUNTER
  // A write of CYCLE_LO loads the counter with the staged CYCLE_HI word.
  logic [63:0] cycles_q;
  logic [31:0] load_hi_q;
  logic [31:0] cycle_hi_latch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q <= '0;
      load_hi_q <= '0;
      cycle_hi_latch_q <= '0;
    end else begin
      if (reg_write && (reg_offset == OffCycleLo)) begin
        cycles_q <= {load_hi_q, byte_merge(cycles_q[31:0], reg_req_i.wdata, reg_req_i.strb)};
      end else begin
        cycles_q <= cycles_q + 64'd1;
      end
      if (reg_write && (reg_offset == OffCycleHi)) begin
        load_hi_q <= byte_merge(load_hi_q, reg_req_i.wdata, reg_req_i.strb);
      end
      if (reg_read && (reg_offset == OffCycleLo)) begin
        cycle_hi_latch_q <= cycles_q[63:32];
      end
    end
  end

  // TICK
  logic [$clog2(TickCycles)-1:0] tick_count_q;
  logic tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q <= '0;
      tick_q <= 1'b0;
    end else begin
      tick_q <= (tick_count_q == $clog2(TickCycles)'(TickCycles - 1));
      if (tick_count_q == $clog2(TickCycles)'(TickCycles - 1)) begin
        tick_count_q <= '0;
      end else begin
        tick_count_q <= tick_count_q + 1'b1;
      end
    end
  end

  assign tick_250ns_o = tick_q;

  // EVENT LOG
  typedef struct packed {
    logic [63:0]             cycles;
    event_type_e             kind;
    logic [PortIdxWidth-1:0] port;
    logic [15:0]             detail;
  } log_entry_t;

  typedef enum logic [2:0] {
    HeadEmpty   = 3'd0,
    HeadRead    = 3'd1,
    HeadConvert = 3'd2,
    HeadWait    = 3'd3,
    HeadValid   = 3'd4
  } head_state_e;

  logic log_read;
  log_entry_t log_rdata;
  logic [LogCountWidth-1:0] log_count;
  logic log_pending;
  logic [LogLostWidth-1:0] log_lost;
  head_state_e head_state_q;
  log_entry_t head_q;
  logic [NsWidth-1:0] head_ns_q;
  logic head_pop;

  cal_time_log #(
      .Build(Build),
      .Depth(LogDepth)
  ) u_log (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cycles_i    (cycles_q),
      .port_event_i(port_event_i),
      .msi_event_i (msi_event_i),
      .read_i      (log_read),
      .rdata_o     (log_rdata),
      .count_o     (log_count),
      .pending_o   (log_pending),
      .lost_o      (log_lost)
  );

  assign log_read = (head_state_q == HeadEmpty) && (log_count != '0);
  assign head_pop = reg_write && (reg_offset == OffEventPop) && (head_state_q == HeadValid);

  // DIVIDER SHARING
  // The divider returns results in order, so a small queue of request kinds
  // tells sample and log results apart.
  logic sample_want;
  logic log_want;
  logic issue_sample;
  logic issue_log;
  logic kind_full;
  logic kind_empty;
  logic kind_is_log;
  logic [1:0] kind_count;
  logic sample_req_q;
  logic sample_busy_q;
  logic [63:0] sample_cycles_q;

  assign sample_want = sample_req_q;
  assign log_want = (head_state_q == HeadConvert);
  assign issue_sample = sample_want && !kind_full;
  assign issue_log = log_want && !sample_want && !kind_full;

  assign div_valid_o = issue_sample || issue_log;
  assign div_cycles_o = issue_sample ? sample_cycles_q : (issue_log ? head_q.cycles : '0);

  cal_fifo #(
      .Width(1),
      .Depth(2)
  ) u_kind (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (div_valid_o),
      .push_data_i(issue_log),
      .full_o     (kind_full),
      .pop_i      (div_valid_i),
      .pop_data_o (kind_is_log),
      .empty_o    (kind_empty),
      .count_o    (kind_count)
  );

  // HEAD ENTRY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_state_q <= HeadEmpty;
      head_q <= '0;
      head_ns_q <= '0;
    end else begin
      unique case (head_state_q)
        HeadEmpty: begin
          if (log_read) begin
            head_state_q <= HeadRead;
          end
        end
        HeadRead: begin
          head_q <= log_rdata;
          head_state_q <= HeadConvert;
        end
        HeadConvert: begin
          if (issue_log) begin
            head_state_q <= HeadWait;
          end
        end
        HeadWait: begin
          if (div_valid_i && kind_is_log) begin
            head_ns_q <= div_ns_i;
            head_state_q <= HeadValid;
          end
        end
        HeadValid: begin
          if (head_pop) begin
            head_state_q <= HeadEmpty;
          end
        end
        default: head_state_q <= HeadEmpty;
      endcase
    end
  end

  // SAMPLE
  // A sample request while one is converting is ignored.
  logic [NsWidth-1:0] sample_ns_q;
  logic [31:0] sample_cycle_hi_latch_q;
  logic [NsWidth-1:32] sample_ns_latch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_req_q <= 1'b0;
      sample_busy_q <= 1'b0;
      sample_cycles_q <= '0;
      sample_ns_q <= '0;
      sample_cycle_hi_latch_q <= '0;
      sample_ns_latch_q <= '0;
    end else begin
      if (reg_write && (reg_offset == OffCtrl) && reg_req_i.strb[0] && reg_req_i.wdata[0] &&
          !sample_busy_q) begin
        sample_req_q <= 1'b1;
        sample_busy_q <= 1'b1;
        sample_cycles_q <= cycles_q;
      end else if (issue_sample) begin
        sample_req_q <= 1'b0;
      end
      if (div_valid_i && !kind_is_log) begin
        sample_ns_q   <= div_ns_i;
        sample_busy_q <= 1'b0;
      end
      if (reg_read && (reg_offset == OffSampleCycleLo)) begin
        sample_cycle_hi_latch_q <= sample_cycles_q[63:32];
      end
      if (reg_read && (reg_offset == OffSampleNsLo)) begin
        sample_ns_latch_q <= sample_ns_q[NsWidth-1:32];
      end
    end
  end

  // EVENT REGISTERS
  logic irq_enable_q;
  logic lost_flag_q;
  logic [LostWidth-1:0] lost_count_q;
  logic [LostWidth:0] lost_sum;
  logic [NsWidth-1:32] event_ns_latch_q;
  logic [31:0] event_cycle_hi_latch_q;
  logic irq_q;
  logic head_valid;

  assign head_valid = (head_state_q == HeadValid);
  assign lost_sum   = {1'b0, lost_count_q} + (LostWidth + 1)'(log_lost);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= 1'b0;
      lost_flag_q <= 1'b0;
      lost_count_q <= '0;
      event_ns_latch_q <= '0;
      event_cycle_hi_latch_q <= '0;
      irq_q <= 1'b0;
    end else begin
      if (reg_write && (reg_offset == OffEventCtrl) && reg_req_i.strb[0]) begin
        irq_enable_q <= reg_req_i.wdata[0];
      end
      if (reg_write && (reg_offset == OffEventLost)) begin
        lost_flag_q  <= 1'b0;
        lost_count_q <= '0;
      end else if (log_lost != '0) begin
        lost_flag_q  <= 1'b1;
        lost_count_q <= lost_sum[LostWidth] ? '1 : lost_sum[LostWidth-1:0];
      end
      if (reg_read && (reg_offset == OffEventNsLo)) begin
        event_ns_latch_q <= head_ns_q[NsWidth-1:32];
      end
      if (reg_read && (reg_offset == OffEventCycleLo)) begin
        event_cycle_hi_latch_q <= head_q.cycles[63:32];
      end
      irq_q <= irq_enable_q && (head_state_q != HeadEmpty || log_count != '0 || log_pending);
    end
  end

  assign irq_event_o = irq_q;

  // REGISTER READ
  logic [31:0] read_data;
  regbus_rsp_t rsp_q;

  always_comb begin
    unique case (reg_offset)
      OffCtrl: read_data = {31'h0, sample_busy_q};
      OffCycleLo: read_data = cycles_q[31:0];
      OffCycleHi: read_data = cycle_hi_latch_q;
      OffSampleCycleLo: read_data = sample_cycles_q[31:0];
      OffSampleCycleHi: read_data = sample_cycle_hi_latch_q;
      OffSampleNsLo: read_data = sample_ns_q[31:0];
      OffSampleNsMid: read_data = sample_ns_latch_q[63:32];
      OffSampleNsHi: read_data = 32'(sample_ns_latch_q[NsWidth-1:64]);
      OffEventCtrl: read_data = {31'h0, irq_enable_q};
      OffEventStatus: read_data = {15'h0, lost_flag_q, 7'h0, head_valid, 1'b0, log_count};
      OffEventLost: read_data = 32'(lost_count_q);
      OffEventInfo:
      read_data = head_valid ?
          {head_q.detail, 7'h0, 1'b1, 1'b0, head_q.port, 2'b00, head_q.kind} : '0;
      OffEventNsLo: read_data = head_valid ? head_ns_q[31:0] : '0;
      OffEventNsMid: read_data = event_ns_latch_q[63:32];
      OffEventNsHi: read_data = 32'(event_ns_latch_q[NsWidth-1:64]);
      OffEventCycleLo: read_data = head_valid ? head_q.cycles[31:0] : '0;
      OffEventCycleHi: read_data = event_cycle_hi_latch_q;
      default: read_data = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.rdata <= reg_read ? read_data : '0;
      rsp_q.error <= 1'b0;
    end
  end

  assign reg_rsp_o = rsp_q;

  logic unused_kind;
  assign unused_kind = ^{kind_count, kind_empty};

  // ASSERTIONS
  `CAL_ASSERT(time_div_result_expected, div_valid_i |-> !kind_empty)
  `CAL_ASSERT(time_tick_period, tick_q |=> !tick_q)
  `CAL_ASSERT(time_head_read_data, (head_state_q == HeadRead) |-> $past(log_read))
  `CAL_ASSERT_KNOWN(time_event_known, msi_event_i.valid)
  `CAL_COVER(time_cover_sample, issue_sample)
  `CAL_COVER(time_cover_lost, log_lost != '0)

endmodule
