// A peer completion whose fence is met but whose egress port grants no completion
// credits, while 200 later writes of its source complete; traffic then stops and
// the requester grants credits
task automatic test_order_cpl_fence_met_then_held();
  int unsigned requester = (NumPorts > 2) ? 2 : 1;
  int unsigned target = 0;
  localparam int unsigned Reads = 2;                 // 512 bytes each, the Cpl queue's 1 KB of payload
  localparam int unsigned Later = 200;
  cal_tlp request;
  cal_tlp cpl;
  int index;
  int peer_at;
  int ahead;
  longint unsigned granted;
  reset_block();
  configure(1);
  wait_links_ready();
  cam_write(0, port_rid(requester), 16'hFFFF, 48'(peer_base(target)),
            48'(peer_base(target) + PeerWindowSize - 4096), 1, 0, target);
  cam_commit();
  order_monitor_start();

  // Completions of the requester's own host reads fill its egress Cpl payload
  link_fc_withhold[requester][ClassCpl] = 1;
  wait_cycles(4);
  for (int i = 0; i < Reads; i++) send(requester, make_read(requester, order_host_addr(i, i), 512, 8'(i)));
  order_wait_reads(Reads, 4000, "cpl_fence_met_then_held");
  wait_cycles(200);

  // The peer read reaches the target's device
  send(requester, make_read(requester, 64'(peer_base(target)) + 64'h40, 64, 8'h80));
  order_wait_tx(target, ClassNonPosted, 2000, index);
  if (index < 0) begin
    cal_scoreboard_pkg::fail($sformatf("cpl_fence_met_then_held: peer read never left port %0d", target));
    wait_idle(2000);
    return;
  end
  request = link_tx_rec[target][index];

  // The device writes host memory, answers, then writes 200 more times
  send(target, make_write(target, order_host_addr(0, 0), 64));
  cpl = new();
  cpl.hdr = ref_cpl_hdr(1, port_rid(target), CplSc, ref_byte_count(request.hdr), ref_requester_id(request.hdr),
                        ref_tag(request.hdr), 7'(ref_addr(request.hdr)), ref_length(request.hdr));
  for (int d = 0; d < ref_length(request.hdr); d++) cpl.data.push_back($urandom);
  send(target, cpl);
  for (int i = 0; i < Later; i++) send(target, make_write(target, order_host_addr(0, 1, 4 * i), 4));
  order_wait_b(0, Later + 1, 5000, "cpl_fence_met_then_held");
  wait_cycles(200);
  if (order_tx_find(requester, ClassCpl) >= 0) begin
    cal_scoreboard_pkg::fail($sformatf("cpl_fence_met_then_held: completion left port %0d without credits",
                                       requester));
  end

  // Credits granted with no other traffic
  link_fc_withhold[requester][ClassCpl] = 0;
  granted = cal_scoreboard_pkg::now;
  begin
    int unsigned waited = 0;
    peer_at = -1;
    while (peer_at < 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
      foreach (link_tx_rec[requester][i]) begin
        if (ref_class(link_tx_rec[requester][i].hdr) == ClassCpl && ref_tag(link_tx_rec[requester][i].hdr) == 8'h80)
        begin
          peer_at = i;
          break;
        end
      end
    end
  end
  if (peer_at < 0) begin
    cal_scoreboard_pkg::fail($sformatf("cpl_fence_met_then_held: peer completion not sent within 2000 cycles of the grant at %0d",
                                       granted));
  end else begin
    longint unsigned sent = link_tx_rec[requester][peer_at].cycle;
    $display("cpl_fence_met_then_held: credits granted at %0d, peer completion sent at %0d after %0d completions",
             granted, sent, peer_at);
    if (sent > granted + OrderSlotWait) begin
      cal_scoreboard_pkg::fail($sformatf("cpl_fence_met_then_held: peer completion sent %0d cycles after the grant, limit %0d",
                                         sent - granted, OrderSlotWait));
    end
  end
  wait_idle(20000);
  check_credits_returned();
  check_error_log();
endtask
