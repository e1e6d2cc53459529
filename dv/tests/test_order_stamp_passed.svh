// A host read held for a read slot while 200 peer writes issue past it. Peer writes
// complete at issue, so they move the posted issue count and no completion counter.
task automatic test_order_stamp_passed();
  localparam int unsigned FillChan = 1;
  localparam int unsigned Target = 1;
  localparam int unsigned Later = 200;
  localparam int unsigned ReadChan = 2;
  bit [63:0] read_addr = order_host_addr(ReadChan, 1);
  cal_tlp last;
  reset_block();
  configure(1);
  wait_links_ready();
  cam_write(0, port_rid(0), 16'hFFFF, 48'(peer_base(Target)), 48'(peer_base(Target) + PeerWindowSize - 4096), 1, 1,
            Target);
  cam_commit();
  order_monitor_start();

  order_fill_read_slots(0, FillChan);
  send(0, make_write(0, order_host_addr(0, 0), 4));
  send(0, make_read(0, read_addr, 64, 8'hA0));
  for (int i = 0; i < Later; i++) begin
    last = make_write(0, 64'(peer_base(Target)) + 64'(4 * i), 4);
    send(0, last);
  end

  // Every peer write leaves the target port while the read is held, none stalled
  begin
    int unsigned waited = 0;
    while (link_tx_rec[Target].size() < Later && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
  end
  if (link_tx_rec[Target].size() < Later) begin
    cal_scoreboard_pkg::fail($sformatf("stamp_passed: %0d of %0d peer writes left port %0d while the read was held",
                                       link_tx_rec[Target].size(), Later, Target));
  end else begin
    longint unsigned out = link_tx_rec[Target][Later - 1].cycle;
    $display("stamp_passed: last peer write in at %0d, out at %0d", last.cycle, out);
    if (out > last.cycle + 64) begin
      cal_scoreboard_pkg::fail($sformatf("stamp_passed: last peer write took %0d cycles through the block",
                                         out - last.cycle));
    end
  end
  wait_cycles(200);
  if (order_ar_at(ReadChan, ref_chan_addr(read_addr)) != 0) begin
    cal_scoreboard_pkg::fail("stamp_passed: read issued while every read slot was busy");
  end

  order_release_slots(0, FillChan, ReadChan, ref_chan_addr(read_addr), "stamp_passed");
  wait_idle(20000);
  check_credits_returned();
  check_error_log();
endtask
