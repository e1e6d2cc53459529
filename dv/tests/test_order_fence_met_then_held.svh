// A host read whose fence is met but which has no read slot, while 200 later
// writes complete on its channel; posted traffic then stops and a slot frees
task automatic test_order_fence_met_then_held();
  localparam int unsigned FillChan = 1;
  localparam int unsigned Later = 200;
  bit [63:0] read_addr = order_host_addr(0, 1);
  reset_block();
  configure();
  wait_links_ready();
  order_monitor_start();

  order_fill_read_slots(0, FillChan);
  send(0, make_write(0, order_host_addr(0, 0), 4));
  send(0, make_read(0, read_addr, 64, 8'hA0));
  for (int i = 0; i < Later; i++) send(0, make_write(0, order_host_addr(0, 2, 4 * i), 4));

  // Posted writes pass the held read
  order_wait_b(0, Later + 1, 5000, "fence_met_then_held");
  wait_cycles(200);
  if (order_ar_at(0, ref_chan_addr(read_addr)) != 0) begin
    cal_scoreboard_pkg::fail("fence_met_then_held: read issued while every read slot was busy");
  end

  order_release_slots(0, FillChan, 0, ref_chan_addr(read_addr), "fence_met_then_held");
  wait_idle(20000);
  check_credits_returned();
  check_error_log();
endtask
