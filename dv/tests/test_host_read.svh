// Host reads from every port, spread over the channels, with RCB-split completions
task automatic test_host_read();
  reset_block();
  configure();
  for (int c = 0; c < NumChannels; c++) begin
    mem_r_latency[c] = 16;
    mem_reorder[c] = 1;
  end
  wait_links_ready();

  for (int i = 0; i < 16; i++) begin
    for (int p = 0; p < NumPorts; p++) begin
      int unsigned bytes = 4 + $urandom % 509;
      int unsigned offset = $urandom % 4096;
      if (offset + bytes > 4096) offset = 4096 - bytes;
      // The Length field may cover at most 128 dwords
      if ((offset % 4) + bytes > 512) bytes = 512 - (offset % 4);
      send(p, make_read(p, HostBase + 64'(4096 * (i + 16 * p)) + offset, bytes, 8'(i)));
    end
  end
  wait_idle(100000);
  check_credits_returned();
  check_error_log();
endtask
