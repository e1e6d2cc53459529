// Unit test of the page interleave and nanosecond dividers against / and %.

module tb_cdiv;

  localparam int unsigned PageWidth = 36;
  localparam int unsigned CycleWidth = 64;
  localparam int unsigned NsWidth = 67;
  localparam int unsigned ChanLatency = 1;
  localparam int unsigned QuotLatency = 2;
  localparam int unsigned NsLatency = 5;
  localparam int unsigned HistDepth = 8;
  localparam int unsigned RandomCycles = 40000;
  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned MaxErrors = 10;
  localparam int unsigned ResetCycle = 3000;

  // CLOCK, RESET, WATCHDOG
  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $error("watchdog: test still running after %0d cycles", cycle);
      $fatal(1, "tb_cdiv watchdog");
    end
  end

  // RANDOM SOURCE
  // xorshift64 keeps the stimulus identical in every simulator for a seed.
  logic [63:0] rng_state;

  function automatic logic [63:0] next_random();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  // DEVICES UNDER TEST
  logic chan_valid_in;
  logic [PageWidth-1:0] page_in;
  logic ns_valid_in;
  logic [CycleWidth-1:0] cycles_in;

  logic chan6_valid;
  logic [2:0] chan6;
  logic quot6_valid;
  logic [PageWidth-1:0] quot6;
  logic chan3_valid;
  logic [2:0] chan3;
  logic quot3_valid;
  logic [PageWidth-1:0] quot3;
  logic ns_valid;
  logic [NsWidth-1:0] ns;

  cal_cdiv_chan #(
      .NumChannels(6)
  ) u_chan6 (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .valid_i     (chan_valid_in),
      .page_i      (page_in),
      .chan_valid_o(chan6_valid),
      .chan_o      (chan6),
      .quot_valid_o(quot6_valid),
      .quot_o      (quot6)
  );

  cal_cdiv_chan #(
      .NumChannels(3)
  ) u_chan3 (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .valid_i     (chan_valid_in),
      .page_i      (page_in),
      .chan_valid_o(chan3_valid),
      .chan_o      (chan3),
      .quot_valid_o(quot3_valid),
      .quot_o      (quot3)
  );

  cal_cdiv_ns u_ns (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (ns_valid_in),
      .cycles_i(cycles_in),
      .valid_o (ns_valid),
      .ns_o    (ns)
  );

  // STIMULUS HISTORY
  // Entry k holds what was applied k cycles ago; reset clears it because the
  // pipelines drop everything in flight.
  logic [HistDepth-1:0] hist_chan_valid;
  logic [PageWidth-1:0] hist_page[HistDepth];
  logic [HistDepth-1:0] hist_ns_valid;
  logic [CycleWidth-1:0] hist_cycles[HistDepth];

  int unsigned chan_checked;
  int unsigned quot_checked;
  int unsigned ns_checked;

  task automatic fail(input string what);
    $error("cycle %0d: %s", cycle, what);
    errors++;
    if (errors >= MaxErrors) begin
      $fatal(1, "tb_cdiv: %0d errors", errors);
    end
  endtask

  // EXPECTED VALUES
  function automatic logic [2:0] expect_chan(input logic [PageWidth-1:0] page,
                                             input int unsigned n);
    return 3'(page % PageWidth'(n));
  endfunction

  function automatic logic [PageWidth-1:0] expect_quot(input logic [PageWidth-1:0] page,
                                                       input int unsigned n);
    return page / PageWidth'(n);
  endfunction

  function automatic logic [127:0] expect_ns(input logic [CycleWidth-1:0] cycles);
    logic [127:0] product;
    product = 128'(cycles) * 128'd25;
    return product / 128'd9;
  endfunction

  task automatic check_outputs();
    logic [127:0] ns_full;

    if (chan6_valid !== hist_chan_valid[ChanLatency-1] || chan3_valid !== hist_chan_valid[ChanLatency-1]) begin
      fail($sformatf(
           "channel valid %b/%b, expected %b",
           chan6_valid,
           chan3_valid,
           hist_chan_valid[ChanLatency-1]
           ));
    end else if (hist_chan_valid[ChanLatency-1]) begin
      chan_checked++;
      if (chan6 !== expect_chan(hist_page[ChanLatency-1], 6)) begin
        fail($sformatf(
             "page %h: channel of 6 is %0d, expected %0d",
             hist_page[ChanLatency-1],
             chan6,
             expect_chan(
                 hist_page[ChanLatency-1], 6
             )
             ));
      end
      if (chan3 !== expect_chan(hist_page[ChanLatency-1], 3)) begin
        fail($sformatf(
             "page %h: channel of 3 is %0d, expected %0d",
             hist_page[ChanLatency-1],
             chan3,
             expect_chan(
                 hist_page[ChanLatency-1], 3
             )
             ));
      end
    end

    if (quot6_valid !== hist_chan_valid[QuotLatency-1] || quot3_valid !== hist_chan_valid[QuotLatency-1]) begin
      fail($sformatf(
           "quotient valid %b/%b, expected %b",
           quot6_valid,
           quot3_valid,
           hist_chan_valid[QuotLatency-1]
           ));
    end else if (hist_chan_valid[QuotLatency-1]) begin
      quot_checked++;
      if (quot6 !== expect_quot(hist_page[QuotLatency-1], 6)) begin
        fail($sformatf(
             "page %h: quotient by 6 is %h, expected %h",
             hist_page[QuotLatency-1],
             quot6,
             expect_quot(
                 hist_page[QuotLatency-1], 6
             )
             ));
      end
      if (quot3 !== expect_quot(hist_page[QuotLatency-1], 3)) begin
        fail($sformatf(
             "page %h: quotient by 3 is %h, expected %h",
             hist_page[QuotLatency-1],
             quot3,
             expect_quot(
                 hist_page[QuotLatency-1], 3
             )
             ));
      end
    end

    if (ns_valid !== hist_ns_valid[NsLatency-1]) begin
      fail($sformatf("ns valid %b, expected %b", ns_valid, hist_ns_valid[NsLatency-1]));
    end else if (hist_ns_valid[NsLatency-1]) begin
      ns_checked++;
      ns_full = expect_ns(hist_cycles[NsLatency-1]);
      if (ns_full[127:NsWidth] != '0 || ns !== ns_full[NsWidth-1:0]) begin
        fail($sformatf("cycles %h: ns %h, expected %h", hist_cycles[NsLatency-1], ns, ns_full));
      end
    end
  endtask

  task automatic push_history();
    for (int k = HistDepth - 1; k > 0; k--) begin
      hist_page[k]   = hist_page[k-1];
      hist_cycles[k] = hist_cycles[k-1];
    end
    hist_chan_valid = {hist_chan_valid[HistDepth-2:0], chan_valid_in && rst_n};
    hist_ns_valid = {hist_ns_valid[HistDepth-2:0], ns_valid_in && rst_n};
    hist_page[0] = page_in;
    hist_cycles[0] = cycles_in;
  endtask

  // One cycle: outputs of the last edge are checked, then new inputs applied.
  task automatic step(input logic chan_valid, input logic [PageWidth-1:0] page,
                      input logic ns_valid_next, input logic [CycleWidth-1:0] cycles);
    @(negedge clk);
    cycle++;
    check_outputs();
    chan_valid_in = chan_valid;
    page_in = page;
    ns_valid_in = ns_valid_next;
    cycles_in = cycles;
    if (cycle == ResetCycle) begin
      rst_n = 1'b0;
      hist_chan_valid = '0;
      hist_ns_valid = '0;
    end else if (cycle == ResetCycle + 3) begin
      rst_n = 1'b1;
    end
    push_history();
  endtask

  // CORNER VALUES
  function automatic logic [CycleWidth-1:0] corner(input int unsigned index,
                                                   input int unsigned width);
    logic [CycleWidth-1:0] mask;
    logic [CycleWidth-1:0] value;
    int unsigned position;
    int signed offset;
    mask = (width >= CycleWidth) ? '1 : ((CycleWidth'(1) << width) - 1);
    position = (index / 28) % width;
    offset = int'((index / 4) % 7) - 3;
    case (index % 4)
      0: value = (CycleWidth'(1) << position) + CycleWidth'(offset);
      1: value = ((CycleWidth'(1) << position) - 1) + CycleWidth'(offset);
      2: value = mask - (CycleWidth'(1) << position) + CycleWidth'(offset);
      default: value = ~((CycleWidth'(1) << position) - 1) + CycleWidth'(offset);
    endcase
    return value & mask;
  endfunction

  function automatic logic [CycleWidth-1:0] random_value(input int unsigned width);
    logic [CycleWidth-1:0] mask;
    logic [CycleWidth-1:0] value;
    logic [CycleWidth-1:0] raw;
    mask = (width >= CycleWidth) ? '1 : ((CycleWidth'(1) << width) - 1);
    raw  = next_random();
    case (next_random() % 8)
      0:       value = raw;
      1:       value = raw | (mask & ~(mask >> 4));  // top bits set
      2:       value = (raw % (mask / 64'd3)) * 64'd3 + 64'(next_random() % 3) - 1;
      3:       value = (raw % (mask / 64'd6)) * 64'd6 + 64'(next_random() % 3) - 1;
      4:       value = (raw % (mask / 64'd9)) * 64'd9 + 64'(next_random() % 3) - 1;
      5:       value = mask - (raw % 64'd4096);
      6:       value = raw % 64'd65536;
      default: value = raw >> (next_random() % 60);
    endcase
    return value & mask;
  endfunction

  // SEQUENCE
  initial begin
    int unsigned seed;
    logic [PageWidth-1:0] page;
    logic [CycleWidth-1:0] cycles;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ 64'(seed);
    if (rng_state == '0) begin
      rng_state = 64'h1;
    end
    $display("tb_cdiv: seed %0d", seed);

    cycle = 0;
    errors = 0;
    chan_checked = 0;
    quot_checked = 0;
    ns_checked = 0;
    rst_n = 1'b0;
    chan_valid_in = 1'b0;
    page_in = '0;
    ns_valid_in = 1'b0;
    cycles_in = '0;
    hist_chan_valid = '0;
    hist_ns_valid = '0;
    for (int k = 0; k < HistDepth; k++) begin
      hist_page[k]   = '0;
      hist_cycles[k] = '0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Fixed values, back to back
    step(1'b1, '0, 1'b1, '0);
    step(1'b1, '1, 1'b1, '1);
    step(1'b1, PageWidth'(6), 1'b1, 64'd9);
    step(1'b1, PageWidth'(5), 1'b1, 64'd8);
    step(1'b1, PageWidth'(1), 1'b1, 64'd1);
    step(1'b1, {1'b1, (PageWidth - 1)'(0)}, 1'b1, {1'b1, 63'd0});

    // Powers of two and their neighbours, all ones below and above a bit
    for (int unsigned index = 0; index < 4 * 7 * CycleWidth; index++) begin
      page   = PageWidth'(corner(index, PageWidth));
      cycles = corner(index, CycleWidth);
      step(1'b1, page, 1'b1, cycles);
    end

    // Random values with gaps
    for (int unsigned n = 0; n < RandomCycles; n++) begin
      page   = PageWidth'(random_value(PageWidth));
      cycles = random_value(CycleWidth);
      step(next_random() % 4 != 0, page, next_random() % 4 != 0, cycles);
    end

    // Drain
    for (int unsigned n = 0; n < HistDepth; n++) begin
      step(1'b0, '0, 1'b0, '0);
    end

    $display("tb_cdiv: %0d channels, %0d quotients, %0d timestamps checked", chan_checked,
             quot_checked, ns_checked);
    if (errors != 0 || chan_checked == 0 || quot_checked == 0 || ns_checked == 0) begin
      $error("tb_cdiv: %0d errors", errors);
      $fatal(1, "tb_cdiv failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
