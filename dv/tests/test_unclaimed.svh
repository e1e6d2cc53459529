// Requests outside every window: UR for reads, drop and log for writes
task automatic test_unclaimed();
  reset_block();
  configure();
  wait_links_ready();

  for (int p = 0; p < NumPorts; p++) begin
    send(p, make_write(p, UnclaimedAddr + 64'(p * 4096), 64));
    send(p, make_read(p, UnclaimedAddr + 64'(p * 4096), 64, 8'(p)));
    // MSI window takes only 1-DW writes
    send(p, make_write(p, MsiBase, 8));
    send(p, make_read(p, MsiBase, 4, 8'(16 + p)));
  end
  wait_idle(20000);

  // Bus Master Enable clear makes every request UR
  u_apb.apb_write(type1_reg(0, 1), 32'h0000_0002);
  send(0, make_write(0, HostBase + 64'h1000, 64));
  send(0, make_read(0, HostBase + 64'h1000, 64, 8'h40));
  wait_idle(20000);
  check_credits_returned();
  check_error_log();
endtask
