// A link down, a containment and an ENABLE clear meet a PTM dialog of one port,
// from a few cycles after the Request's beat to a few cycles after its
// Response's start beat. The Request is answered exactly or dropped, the next
// answer is a Response without data and the counters stay consistent.
task automatic test_ptm_link_events();
  int unsigned port = NumPorts - 1;
  ptm_ev_kind_e kinds[3] = '{PtmEvLinkDown, PtmEvContain, PtmEvDisable};
  longint unsigned req_at;
  longint unsigned resp_at;
  longint unsigned latency;
  int offsets[$];

  cpu_setup();
  link_rate_model[port] = 0;
  ptm_ev_reset_base();
  ptm_ev_setup(port, 16'd37, 16'd411);
  ptm_ev_dialog(port, "ptm_link_events first dialog", req_at, resp_at);
  ptm_ev_dialog(port, "ptm_link_events second dialog", req_at, resp_at);
  latency = resp_at - req_at;
  $display("ptm_link_events: Response %0d cycles after the Request on an idle port (limit %0d)", latency,
           PtmEvBudget);
  if (resp_at == 0 || latency > PtmEvBudget) begin
    cal_scoreboard_pkg::fail($sformatf("ptm_link_events: Response %0d cycles after the Request, limit %0d", latency,
                                       PtmEvBudget));
    latency = PtmEvBudget;
  end
  ptm_ev_check_counts(port, "ptm_link_events first dialogs", 2, 2, 0);

  ptm_ev_offsets(latency, offsets);
  foreach (kinds[k]) begin
    foreach (offsets[i]) begin
      ptm_ev_round(port, kinds[k], offsets[i], '0, $sformatf("ptm_link_events %s offset %0d",
                                                            ptm_ev_kind_name(kinds[k]), offsets[i]));
    end
  end
  $display("%s", $sformatf({"ptm_link_events: %0d rounds, Request answered in %0d (without data after the ",
                            "event in %0d, stored in %0d), dropped in %0d, answer flushed in %0d, Request not ",
                            "taken in %0d"}, 3 * offsets.size(), ptm_ev_answered, ptm_ev_answered_late,
                           ptm_ev_stored_late, ptm_ev_dropped, ptm_ev_flushed, ptm_ev_not_counted));
  check_credits_returned();
  check_error_log();
endtask
