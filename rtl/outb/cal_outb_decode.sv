// Address decode of one CPU request: ECAM window, then the ports' bridge windows.
module cal_outb_decode
  import cal_pkg::*;
  import cal_outb_pkg::*;
#(
    parameter int unsigned NumPorts = 8
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  cal_cfg_t                cfg_i,          // ECAM base and the Type 1 windows only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [NumPorts-1:0] port_normal_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_ax_t                 ax_i,           // address, length, size and burst only
    /* verilator lint_on UNUSEDSIGNAL */
    output dec_t                    dec_o
);

  localparam int unsigned PortSelWidth = (NumPorts > 1) ? $clog2(NumPorts) : 1;

  // The small build reads only the low bits of a port number
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PortSelWidth-1:0] psel(logic [PortIdxWidth-1:0] port);
    return PortSelWidth'(port);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned SpanWidth = 14;

  logic [7:0] bus;
  logic [4:0] dev;
  logic [2:0] func;
  logic ecam_hit;
  logic single_dword;
  logic burst_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SpanWidth-1:0] span_end;  // only the page carry is read
  /* verilator lint_on UNUSEDSIGNAL */
  logic crosses_page;
  logic [NumPorts-1:0] bus_hit;
  logic [NumPorts-1:0] window_hit;
  logic bus_found;
  logic [PortIdxWidth-1:0] bus_port;
  logic window_found;
  logic [PortIdxWidth-1:0] window_port;

  assign bus = ax_i.addr[27:20];
  assign dev = ax_i.addr[19:15];
  assign func = ax_i.addr[14:12];
  assign ecam_hit = (ax_i.addr[AddrWidth-1:28] == cfg_i.ecam_base);
  assign single_dword = (ax_i.len == '0) && (ax_i.size <= 3'd2);
  assign burst_ok = (ax_i.burst == AxiBurstIncr) || (ax_i.len == '0);

  // BURST EXTENT
  // Last byte of the burst relative to the start of its 4 KB page
  always_comb begin
    logic [SpanWidth-1:0] aligned;
    aligned  = SpanWidth'(ax_i.addr[11:0]) & ~((SpanWidth'(1) << ax_i.size) - SpanWidth'(1));
    span_end = aligned + ((SpanWidth'(ax_i.len) + SpanWidth'(1)) << ax_i.size) - SpanWidth'(1);
  end
  assign crosses_page = (span_end[SpanWidth-1:12] != '0);

  // PORT RANGES
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      port_cfg_t pc;  // window and bus fields only
      /* verilator lint_on UNUSEDSIGNAL */
      logic mem_open;
      logic pref_open;
      logic mem_hit;
      logic pref_hit;
      logic [63:20] page;
      pc = cfg_i.port[p];
      page = 44'(ax_i.addr[AddrWidth-1:20]);
      bus_hit[p] = (bus == pc.sec_bus) || ((bus > pc.sec_bus) && (bus <= pc.sub_bus));
      mem_open = pc.mem_space_en && (pc.mem_base <= pc.mem_limit);
      pref_open = pc.mem_space_en && (pc.pref_base <= pc.pref_limit);
      mem_hit = mem_open && (ax_i.addr[AddrWidth-1:32] == '0) &&
          (ax_i.addr[31:20] >= pc.mem_base) && (ax_i.addr[31:20] <= pc.mem_limit);
      pref_hit = pref_open && (page >= pc.pref_base) && (page <= pc.pref_limit);
      window_hit[p] = mem_hit || pref_hit;
    end
  end

  // LOWEST PORT WINS
  always_comb begin
    bus_found = 1'b0;
    bus_port = '0;
    window_found = 1'b0;
    window_port = '0;
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (bus_hit[p]) begin
        bus_found = 1'b1;
        bus_port  = PortIdxWidth'(p);
      end
      if (window_hit[p]) begin
        window_found = 1'b1;
        window_port  = PortIdxWidth'(p);
      end
    end
  end

  // OUTCOME
  always_comb begin
    dec_o = '0;
    dec_o.kind = DecDecErr;
    dec_o.target.bus = bus;
    dec_o.target.dev = dev;
    dec_o.target.func = func;
    dec_o.reg_num = ax_i.addr[11:2];
    if (ecam_hit) begin
      if (!single_dword) begin
        dec_o.kind = DecSlvErr;
      end else if (bus == 8'd0) begin
        if ((32'(dev) < NumPorts) && (func == 3'd0)) begin
          dec_o.kind = DecCfgLocal;
          dec_o.port = PortIdxWidth'(dev);
        end else begin
          dec_o.kind = DecMasterAbort;
        end
      end else if (!bus_found) begin
        dec_o.kind = DecMasterAbort;
      end else begin
        dec_o.port = bus_port;
        dec_o.cfg_type1 = (bus != cfg_i.port[bus_port].sec_bus);
        if (!dec_o.cfg_type1 && (dev != 5'd0)) begin
          dec_o.kind = DecMasterAbort;
        end else if (!port_normal_i[psel(bus_port)]) begin
          dec_o.kind = DecSlvErr;
        end else begin
          dec_o.kind = DecCfgTlp;
        end
      end
    end else if (window_found) begin
      dec_o.port = window_port;
      if (!port_normal_i[psel(window_port)] || !burst_ok || crosses_page) begin
        dec_o.kind = DecSlvErr;
      end else begin
        dec_o.kind = DecMmio;
      end
    end
  end

endmodule
