// Peer reads of port 0 that time out while port 0's synthesized completion queue is
// full, so that none of their Completer Aborts can be queued before a surprise link
// down flushes port 0. Every timeout must still be counted on the requester's port.
localparam bit [15:0] RegSynFull = 16'h3008;
localparam int unsigned FlushCountReads = 3;
localparam int unsigned FlushCountPartnerCplh = 32;      // completion headers granted once, never returned
localparam int unsigned FlushCountUrGap = 10;
localparam int unsigned FlushCountUrLimit = 160;
localparam longint unsigned FlushCountAfterAnswer = 1000;
// Unsupported everywhere: above the 48-bit host window, and its low bits in no window either
localparam bit [63:0] FlushCountUrAddr = 64'h0001_0000_7000_0000;

task automatic test_peer_timeout_flush_count();
  int unsigned p = 0;
  int unsigned q = 1;
  longint unsigned limit = 200 * TickCycles;   // the smallest programmable period
  cal_tlp reads[FlushCountReads];
  longint unsigned sent_at[FlushCountReads];
  longint unsigned last_sent = 0;
  longint unsigned down_at;
  longint unsigned at;
  int unsigned urs = 0;
  int unsigned aborts = 0;
  int unsigned count;
  bit [31:0] syn_full = 0;
  bit [31:0] state;
  int idx;

  reset_block();
  configure(1);
  cal_scoreboard_pkg::cpl_abort_by_test[p] = 1;
  wait_links_ready();
  cam_open_all();
  u_apb.apb_write(RegCplTimeout, 200);

  // PARTNER CREDITS OF PORT 0
  // Only port 0's completions go to its partner, so freezing every class withholds
  // just the completion credits beyond the first grant.
  link_fc_hdr_window[p] = FlushCountPartnerCplh;
  link_fc_data_window[p] = 256;
  link_fc_infinite[p] = 0;
  link_fc_freeze[p] = 1;
  wait_cycles(4);

  // PEER READS THAT PORT 1 NEVER ANSWERS
  for (int i = 0; i < FlushCountReads; i++) begin
    reads[i] = make_read(p, 64'(peer_base(q)) + 64'(32'h100 * i), 4, 8'(8'h40 + i));
    send(p, reads[i]);
  end
  for (int i = 0; i < FlushCountReads; i++) begin
    wait_tx_match(q, reads[i].hdr, 2000, idx);
    if (idx < 0) begin
      cal_scoreboard_pkg::fail($sformatf("peer_timeout_flush_count: peer read %0d never reached port %0d", i, q));
      return;
    end
    sent_at[i] = link_tx_rec[q][idx].cycle;
    if (sent_at[i] > last_sent) last_sent = sent_at[i];
  end
  $display("peer_timeout_flush_count: peer reads left port %0d at cycles %0d, %0d and %0d", q, sent_at[0], sent_at[1],
           sent_at[2]);

  // UNSUPPORTED READS UNTIL THE SYNTHESIZED QUEUE IS FULL
  while (syn_full[15:0] == 0 && urs < FlushCountUrLimit) begin
    longint unsigned next = cal_scoreboard_pkg::now + FlushCountUrGap;
    send(p, make_read(p, FlushCountUrAddr + 64'(64 * urs), 4, 8'(8'h50 + urs)));
    urs++;
    u_apb.apb_read(RegSynFull, syn_full);
    while (cal_scoreboard_pkg::now < next) @(posedge clk);
  end
  $display("peer_timeout_flush_count: SYN_FULL %0d after %0d unsupported reads", syn_full[15:0], urs);
  if (syn_full[15:0] == 0) begin
    cal_scoreboard_pkg::fail($sformatf("peer_timeout_flush_count: SYN_FULL still zero after %0d unsupported reads",
                                       urs));
    return;
  end

  // SURPRISE LINK DOWN AFTER EVERY TIMEOUT IS DUE
  // The last timeout is answered by the second tick after its expiry, so at the
  // latest one period and 1 us after its read's first beat.
  down_at = last_sent + limit + MicroCycles + FlushCountAfterAnswer;
  while (cal_scoreboard_pkg::now < down_at) @(posedge clk);
  u_apb.apb_read(RegSynFull, syn_full);
  $display("peer_timeout_flush_count: link down at cycle %0d with SYN_FULL %0d", cal_scoreboard_pkg::now,
           syn_full[15:0]);
  link_want_up[p] = 0;
  cal_scoreboard_pkg::contain_port(p);
  wait_cycles(4);
  drop_unsent(p);
  wait_port_state(p, PortDrained, DrainedBound, at, state);
  if (at == 0) begin
    cal_scoreboard_pkg::fail($sformatf("peer_timeout_flush_count: port %0d not drained, PORT_STATE 0x%08h", p, state));
  end
  link_want_up[p] = 1;
  wait_port_state(p, PortNormal, 4000, at, state);
  if (at == 0) begin
    cal_scoreboard_pkg::fail($sformatf("peer_timeout_flush_count: port %0d not normal again, PORT_STATE 0x%08h", p,
                                       state));
  end
  cal_scoreboard_pkg::release_port(p);
  wait_links_ready();

  // Back to normal: an unsupported read is answered again
  send(p, make_read(p, FlushCountUrAddr + 64'h8000, 4, 8'hF0));
  wait_idle(20000);

  // NO COMPLETER ABORT, EVERY TIMEOUT COUNTED
  foreach (link_tx_rec[p][i]) begin
    cal_tlp c = link_tx_rec[p][i];
    if (ref_class(c.hdr) != ClassCpl || c.hdr[1][15:13] != CplCa) continue;
    aborts++;
    cal_scoreboard_pkg::fail($sformatf("peer_timeout_flush_count: Completer Abort hdr %h left port %0d at cycle %0d",
                                       c.hdr, p, c.cycle));
  end
  read_err_count(p, ErrCplTimeout, count);
  $display("peer_timeout_flush_count: port %0d ERR_COUNT of ErrCplTimeout %0d, %0d Completer Aborts sent", p, count,
           aborts);
  if (count != FlushCountReads) begin
    cal_scoreboard_pkg::fail($sformatf("peer_timeout_flush_count: port %0d ERR_COUNT of ErrCplTimeout is %0d, expected %0d",
                                       p, count, FlushCountReads));
  end
  read_err_count(q, ErrCplTimeout, count);
  if (count != 0) begin
    cal_scoreboard_pkg::fail($sformatf("peer_timeout_flush_count: port %0d ERR_COUNT of ErrCplTimeout is %0d, expected 0",
                                       q, count));
  end
  read_err_count(p, ErrLinkDown, count);
  if (count != 1) begin
    cal_scoreboard_pkg::fail($sformatf("peer_timeout_flush_count: port %0d ERR_COUNT of ErrLinkDown is %0d, expected 1",
                                       p, count));
  end
  read_port_state(p, state);
  if (state[1:0] != PortNormal) begin
    cal_scoreboard_pkg::fail($sformatf("peer_timeout_flush_count: port %0d PORT_STATE 0x%08h at the end", p, state));
  end
  check_credits_returned();
endtask
