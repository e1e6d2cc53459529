// Random posted writes from every port with READY stalls
task automatic test_posted_random();
  int unsigned count = 200;
  reset_block();
  configure();
  for (int c = 0; c < NumChannels; c++) begin
    mem_aw_stall_pct[c] = 30;
    mem_w_stall_pct[c] = 30;
    mem_b_latency[c] = 4 + $urandom % 40;
    mem_reorder[c] = 1;
  end
  wait_links_ready();

  for (int i = 0; i < count; i++) begin
    for (int p = 0; p < NumPorts; p++) begin
      // Length, alignment and byte enables random, never crossing 4 KB
      int unsigned offset = $urandom % 4096;
      int unsigned bytes = 1 + $urandom % (512 - offset % 4);
      bit [63:0] page = HostBase + 64'(($urandom % 4096)) * 4096;
      bit ro = ($urandom % 4) == 0;
      if (offset + bytes > 4096) bytes = 4096 - offset;
      send(p, make_write(p, page + offset, bytes, ro));
    end
  end
  wait_idle(200000);
  check_credits_returned();
  check_error_log();
endtask
