// A CAM entry rewritten from permit to deny while peer writes stream through it.
// Each write must see the whole old table or the whole new one, and once one write
// of the stream is denied every later one is too.
task automatic test_cam_commit_inflight();
  int unsigned target = 1;
  bit [47:0] window = 48'(peer_base(target));
  bit [31:0] status;
  bit [31:0] unused;
  bit slverr;
  int unsigned denied;
  reset_block();
  configure(1);
  wait_links_ready();
  cam_write(0, port_rid(0), 16'hFFFF, window, window + 48'hF000, 1, 1, target);
  cam_commit();
  wait_idle(2000);

  // Stream one-dword writes over four pages, then rewrite the entry mid-stream
  for (int i = 0; i < 200; i++) send(0, make_write(0, 64'(window) + 64'(4096 * (i % 4) + 4 * (i / 4)), 4));
  wait_cycles(60);
  cal_scoreboard_pkg::window_open[0] = 1;
  // Put the write into the model's shadow only; the model's table changes once the commit is done
  u_apb.apb_write(RegCamEntry + 16'h14, {21'h0, 3'(target), 5'h0, 3'b001});
  u_apb.transfer(1'b1, RegCamCtrl, 32'h1, unused, slverr);
  do u_apb.apb_read(RegCamCtrl, status); while (status[0]);
  while (link_send_q[0].size() != 0) @(posedge clk);
  wait_cycles(200);
  cfg.apb_write(RegCamCtrl, 32'h1);
  denied = cal_scoreboard_pkg::close_window(0);
  $display("commit: %0d of 200 writes decided by the new table", denied);
  if (denied == 0) cal_scoreboard_pkg::fail("no write in the stream met the new table");

  // After the commit every write is denied
  for (int i = 0; i < 8; i++) send(0, make_write(0, 64'(window) + 64'(64 * i), 4));
  wait_idle(20000);
  check_credits_returned();
  check_error_log();
endtask
