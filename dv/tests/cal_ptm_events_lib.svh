// PTM DIALOGS AROUND PORT EVENTS
localparam bit [15:0] PtmEvRegBase = 16'h5000;
localparam longint unsigned PtmEvBudget = 32;       // c3 - c2 on an idle port with posted credits
localparam longint unsigned PtmEvAnswerWait = 200;  // cycles after a Request's beat to wait for its Response
localparam longint unsigned PtmEvSettle = 40;       // cycles after a start beat until its t3 is stored

typedef enum int unsigned {
  PtmEvLinkDown,
  PtmEvContain,
  PtmEvDisable,
  PtmEvLoad
} ptm_ev_kind_e;

// What the device has learned, per port
bit              ptm_ev_ctx_valid[MaxPorts];
bit [63:0]       ptm_ev_last_t2[MaxPorts];
bit [63:0]       ptm_ev_last_t3[MaxPorts];
bit [15:0]       ptm_ev_rx_delay[MaxPorts];
bit [15:0]       ptm_ev_tx_delay[MaxPorts];
int unsigned     ptm_ev_tx_seen[MaxPorts];          // link_tx_rec entries already looked at
int unsigned     ptm_ev_count_q[MaxPorts][5];       // counters at the last read

// Counter value = testbench cycle + base. The counter reads 0 in the cycle
// that begins with the second edge after reset, and a loaded value in the
// cycle with PREADY of the CYCLE_LO write.
longint signed   ptm_ev_base;

// Outcomes of the rounds where the specification allows more than one
int unsigned     ptm_ev_answered;
int unsigned     ptm_ev_answered_late;              // a Response without data pushed after the event
int unsigned     ptm_ev_stored_late;                // and its pair stored
int unsigned     ptm_ev_dropped;
int unsigned     ptm_ev_flushed;
int unsigned     ptm_ev_not_counted;

function automatic string ptm_ev_kind_name(ptm_ev_kind_e kind);
  case (kind)
    PtmEvLinkDown: return "link down";
    PtmEvContain:  return "containment";
    PtmEvDisable:  return "enable clear";
    default:       return "counter load";
  endcase
endfunction

// TIME BASE
function automatic bit [63:0] ptm_ev_ns(bit [63:0] cycles);
  bit [127:0] wide = 128'(cycles) * 128'd25 / 128'd9;
  return wide[63:0];
endfunction

// The counter value whose nanoseconds are ns, when there is one
function automatic bit ptm_ev_cycles_of(bit [63:0] ns, output bit [63:0] cycles);
  bit [127:0] wide = (128'(ns) * 128'd9 + 128'd24) / 128'd25;
  cycles = wide[63:0];
  return ptm_ev_ns(cycles) == ns;
endfunction

function automatic bit [63:0] ptm_ev_counter(longint unsigned at);
  return 64'(longint'(at) + ptm_ev_base);
endfunction

function automatic bit [63:0] ptm_ev_t2(int unsigned p, longint unsigned at);
  return ptm_ev_ns(ptm_ev_counter(at)) - 64'(ptm_ev_rx_delay[p]);
endfunction

function automatic bit [63:0] ptm_ev_t3(int unsigned p, longint unsigned at);
  return ptm_ev_ns(ptm_ev_counter(at)) + 64'(ptm_ev_tx_delay[p]);
endfunction

function automatic bit [31:0] ptm_ev_delay_of(bit [63:0] t2, bit [63:0] t3);
  bit [63:0] diff = t3 - t2;
  return diff > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : diff[31:0];
endfunction

// The counter reads 0 in the cycle that begins with the second edge after reset
function automatic void ptm_ev_reset_base();
  ptm_ev_base = -(longint'(reset_cycle) + 3);
endfunction

// MESSAGES
function automatic cal_tlp ptm_ev_request(int unsigned p, bit [2:0] tc = 3'd0, int unsigned length = 0);
  cal_tlp t = new();
  t.hdr = ref_msg_hdr(3'b100, MsgPtmReq, port_rid(p), 8'h00);
  t.hdr[0][22:20] = tc;
  t.hdr[0][9:0] = 10'(length);
  return t;
endfunction

function automatic bit ptm_ev_is_response(tlp_hdr_t hdr);
  return (hdr[0][31:24] == 8'h34 || hdr[0][31:24] == 8'h74) && hdr[1][7:0] == MsgPtmResp;
endfunction

// PTM Responses that left port p since the last call
function automatic void ptm_ev_take(int unsigned p, ref cal_tlp got[$]);
  while (ptm_ev_tx_seen[p] < link_tx_rec[p].size()) begin
    cal_tlp t = link_tx_rec[p][ptm_ev_tx_seen[p]];
    ptm_ev_tx_seen[p]++;
    if (ptm_ev_is_response(t.hdr)) got.push_back(t);
  end
endfunction

// Header fields of a Response, and its master time and payload
function automatic void ptm_ev_decode(int unsigned p, cal_tlp r, string what, output bit has_data,
                                      output bit [63:0] master, output bit [31:0] payload);
  tlp_hdr_t want = '0;
  has_data = r.hdr[0][31:24] == 8'h74;
  master = {r.hdr[2], r.hdr[3]};
  payload = '0;
  want[0] = has_data ? 32'h7400_0001 : 32'h3400_0000;
  want[1] = {cfg.port_id(p), 8'h00, MsgPtmResp};
  if (has_data) begin
    want[2] = r.hdr[2];
    want[3] = r.hdr[3];
  end
  if (r.hdr != want) begin
    cal_scoreboard_pkg::fail($sformatf("%s: port %0d Response at cycle %0d has header %h, expected %h", what, p,
                                       r.cycle, r.hdr, want));
  end
  if (has_data && r.data.size() == 1) begin
    payload = {r.data[0][7:0], r.data[0][15:8], r.data[0][23:16], r.data[0][31:24]};
  end else if (r.data.size() != (has_data ? 1 : 0)) begin
    cal_scoreboard_pkg::fail($sformatf("%s: port %0d Response at cycle %0d carries %0d payload dwords", what, p,
                                       r.cycle, r.data.size()));
  end
endfunction

// SCHEDULING
// Returns at the falling edge after which cycle n is the next cycle sampled
task automatic ptm_ev_at(longint unsigned n);
  do @(negedge clk); while (cycle < n);
endtask

// REGISTERS
function automatic bit [15:0] ptm_ev_reg(int unsigned p, int unsigned offset);
  return 16'(PtmEvRegBase + 32'h40 * p + offset);
endfunction

task automatic ptm_ev_setup(int unsigned p, bit [15:0] rx_delay, bit [15:0] tx_delay);
  int unsigned counts[5];
  ptm_configure(p, 1, rx_delay, tx_delay);
  ptm_ev_rx_delay[p] = rx_delay;
  ptm_ev_tx_delay[p] = tx_delay;
  ptm_ev_ctx_valid[p] = 0;
  ptm_ev_tx_seen[p] = link_tx_rec[p].size();
  ptm_read_counts(p, counts[0], counts[1], counts[2], counts[3], counts[4]);
  for (int i = 0; i < 5; i++) ptm_ev_count_q[p][i] = counts[i];
endtask

// Status and last pair against the model on a quiet port
task automatic ptm_ev_check_state(int unsigned p, string what);
  bit context_valid;
  bit pending;
  bit response_queued;
  bit [63:0] last_t2;
  bit [63:0] last_t3;
  ptm_status(p, context_valid, pending, response_queued);
  if (context_valid != ptm_ev_ctx_valid[p] || pending || response_queued) begin
    cal_scoreboard_pkg::fail($sformatf("%s: port %0d PTM_STATUS context %0d pending %0d queued %0d, expected %0d 0 0",
                                       what, p, context_valid, pending, response_queued, ptm_ev_ctx_valid[p]));
  end
  if (!ptm_ev_ctx_valid[p]) return;
  ptm_read_last(p, last_t2, last_t3);
  if (last_t2 != ptm_ev_last_t2[p] || last_t3 != ptm_ev_last_t3[p]) begin
    bit [63:0] seen_c;
    bit [63:0] want_c;
    bit exact = ptm_ev_cycles_of(last_t2 + 64'(ptm_ev_rx_delay[p]), seen_c);
    void'(ptm_ev_cycles_of(ptm_ev_last_t2[p] + 64'(ptm_ev_rx_delay[p]), want_c));
    cal_scoreboard_pkg::fail($sformatf("%s: port %0d LAST_T2 %0d LAST_T3 %0d, expected %0d %0d (c2 %0d%s, not %0d)",
                                       what, p, last_t2, last_t3, ptm_ev_last_t2[p], ptm_ev_last_t3[p], seen_c,
                                       exact ? "" : " inexact", want_c));
  end
endtask

// Counters against what left the link: requests delivered, Responses seen and
// Responses that may have been flushed after their push
task automatic ptm_ev_check_counts(int unsigned p, string what, int unsigned requests, int unsigned responses,
                                   int unsigned may_flush);
  int unsigned now_count[5];
  int unsigned delta[5];
  ptm_read_counts(p, now_count[0], now_count[1], now_count[2], now_count[3], now_count[4]);
  for (int i = 0; i < 5; i++) begin
    delta[i] = now_count[i] - ptm_ev_count_q[p][i];
    ptm_ev_count_q[p][i] = now_count[i];
  end
  if (now_count[0] != now_count[1] + now_count[2] + now_count[3]) begin
    cal_scoreboard_pkg::fail($sformatf("%s: port %0d REQUESTS %0d, RESPONSES %0d + REPLACED %0d + DISCARDED %0d",
                                       what, p, now_count[0], now_count[1], now_count[2], now_count[3]));
  end
  if (delta[0] != requests || delta[2] != 0 || delta[4] != 0 || delta[1] < responses
      || delta[1] > responses + may_flush) begin
    cal_scoreboard_pkg::fail($sformatf({"%s: port %0d counted %0d requests, %0d responses, %0d replaced, ",
                                        "%0d discarded, %0d received; expected %0d requests, %0d to %0d ",
                                        "responses, no replaced or received"}, what, p, delta[0], delta[1], delta[2],
                                       delta[3], delta[4], requests, responses, responses + may_flush));
  end
  if (delta[1] > responses) ptm_ev_flushed++;
endtask

// ONE DIALOG ON A QUIET PORT
// Response against the model, then the stored pair. Without a known base the
// first stored t2 gives it, and t3 must agree with that base.
task automatic ptm_ev_dialog(int unsigned p, string what, output longint unsigned req_at,
                             output longint unsigned resp_at);
  cal_tlp t = ptm_ev_request(p);
  cal_tlp got[$];
  bit has_data;
  bit [63:0] master;
  bit [31:0] payload;
  bit [63:0] t2;
  bit [63:0] t3;
  req_at = 0;
  resp_at = 0;
  ptm_ev_take(p, got);
  if (got.size() != 0) begin
    cal_scoreboard_pkg::fail($sformatf("%s: port %0d sent %0d Responses before the Request", what, p, got.size()));
    got.delete();
  end
  @(negedge clk);
  send(p, t);
  for (int w = 0; w < 4000 && t.cycle == 0; w++) @(negedge clk);
  if (t.cycle == 0) begin
    cal_scoreboard_pkg::fail($sformatf("%s: port %0d Request never sent", what, p));
    return;
  end
  req_at = t.cycle;
  ptm_ev_at(req_at + PtmEvAnswerWait);
  ptm_ev_take(p, got);
  if (got.size() != 1) begin
    cal_scoreboard_pkg::fail($sformatf("%s: port %0d sent %0d Responses for the Request at cycle %0d, expected one",
                                       what, p, got.size(), req_at));
    return;
  end
  resp_at = got[0].cycle;
  ptm_ev_decode(p, got[0], what, has_data, master, payload);
  if (has_data != ptm_ev_ctx_valid[p]) begin
    cal_scoreboard_pkg::fail($sformatf("%s: port %0d answered the Request at cycle %0d with a %s, expected a %s", what,
                                       p, req_at, has_data ? "ResponseD" : "Response without data",
                                       ptm_ev_ctx_valid[p] ? "ResponseD" : "Response without data"));
  end
  if (has_data && ptm_ev_ctx_valid[p]) begin
    t2 = ptm_ev_t2(p, req_at);
    if (master != t2 || payload != ptm_ev_delay_of(ptm_ev_last_t2[p], ptm_ev_last_t3[p])) begin
      cal_scoreboard_pkg::fail($sformatf("%s: port %0d ResponseD master time %0d payload %0d, expected %0d %0d", what,
                                         p, master, payload, t2,
                                         ptm_ev_delay_of(ptm_ev_last_t2[p], ptm_ev_last_t3[p])));
    end
  end
  ptm_ev_at(resp_at + PtmEvSettle);
  ptm_ev_ctx_valid[p] = 1;
  ptm_ev_last_t2[p] = ptm_ev_t2(p, req_at);
  ptm_ev_last_t3[p] = ptm_ev_t3(p, resp_at);
  ptm_ev_check_state(p, what);
endtask

// EVENTS
// Sets the event going so that its first cycle is at; returns the cycle it took
// effect at the block (link up low, the trigger's last beat, the last APB cycle)
task automatic ptm_ev_fire(int unsigned p, ptm_ev_kind_e kind, longint unsigned at, bit [63:0] value,
                           output longint unsigned fired, output cal_tlp trigger);
  trigger = null;
  case (kind)
    PtmEvLinkDown: begin
      ptm_ev_at(at - 2);
      link_want_up[p] = 0;
      cal_scoreboard_pkg::contain_port(p);
      expect_error_nohdr(p, ErrLinkDown);
      @(negedge clk);
      if (link_up_sig[p]) cal_scoreboard_pkg::fail($sformatf("port %0d: link up still high in cycle %0d", p, at));
      fired = at;
    end
    PtmEvContain: begin
      trigger = make_write(p, host_page(p, 0, 0), 32);
      void'(trigger.data.pop_back());
      ptm_ev_at(at - 2);
      send(p, trigger);
      for (int w = 0; w < 100 && trigger.cycle == 0; w++) @(negedge clk);
      fired = trigger.cycle;
    end
    PtmEvDisable: begin
      ptm_ev_at(at - 4);
      u_apb.apb_write(ptm_ev_reg(p, 32'h00), 32'h0);
      fired = cycle + 1;
    end
    default: begin
      ptm_ev_at(at - 4);
      u_apb.apb_write(16'h4008, value[31:0]);
      fired = cycle + 1;
    end
  endcase
endtask

// Brings the port back to normal and its link up after a link down or containment
task automatic ptm_ev_recover(int unsigned p, ptm_ev_kind_e kind, string what);
  longint unsigned at;
  bit [31:0] state;
  drop_unsent(p);
  wait_port_state(p, PortDrained, DrainedBound, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("%s: not drained, PORT_STATE 0x%08h", what, state));
  if (kind == PtmEvContain) release_and_check(p, what);
  else link_want_up[p] = 1;
  wait_port_state(p, PortNormal, 4000, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("%s: not normal again, PORT_STATE 0x%08h", what, state));
  cal_scoreboard_pkg::release_port(p);
  wait_links_ready();
endtask

// ONE ROUND
// A Request on an idle port whose beat is offset cycles before the event
// (negative: after it), then two dialogs. X is the event's deciding cycle.
task automatic ptm_ev_round(int unsigned p, ptm_ev_kind_e kind, int offset, bit [63:0] value, string what);
  cal_tlp r0 = ptm_ev_request(p);
  cal_tlp late = null;
  cal_tlp trigger;
  cal_tlp got[$];
  longint unsigned start;
  longint unsigned req_plan;
  longint unsigned event_plan;
  longint unsigned fired;
  longint unsigned x;
  longint unsigned req_at;
  longint unsigned resp_at;
  longint signed base_before = ptm_ev_base;
  bit ctx_before = ptm_ev_ctx_valid[p];
  bit [63:0] t2_before = ptm_ev_last_t2[p];
  bit [63:0] t3_before = ptm_ev_last_t3[p];
  bit has_data = 0;
  bit [63:0] master;
  bit [31:0] payload;
  bit context_valid;
  bit pending;
  bit response_queued;
  bit must_answer;
  bit must_not_answer;
  bit counted;
  bit seen;

  // Idle port, then the Request and the event on their planned cycles
  ptm_ev_take(p, got);
  got.delete();
  if (kind == PtmEvLoad) u_apb.apb_write(16'h400C, value[63:32]);
  wait_cycles(64);
  start = cycle + 24;
  req_plan = offset < 0 ? start - longint'(offset) : start;
  event_plan = req_plan + longint'(offset);
  fork
    begin
      ptm_ev_at(req_plan - 2);
      send(p, r0);
    end
    ptm_ev_fire(p, kind, event_plan, value, fired, trigger);
  join
  x = fired;
  if (kind == PtmEvContain) begin
    wait_link_disable(p, 100, seen);
    if (!seen) cal_scoreboard_pkg::fail($sformatf("%s: no link disable", what));
    x = link_disable_rise[p];
  end
  if (kind == PtmEvLoad) ptm_ev_base = longint'(value) - longint'(x);

  // A Request long after an enable clear is counted and never answered
  if (kind == PtmEvDisable) begin
    ptm_ev_at(x + 100);
    late = ptm_ev_request(p);
    send(p, late);
  end

  // Whatever the Request gets, then the port back to normal and enabled
  ptm_ev_at((r0.cycle > x ? r0.cycle : x) + PtmEvAnswerWait);
  if (kind == PtmEvLinkDown || kind == PtmEvContain) ptm_ev_recover(p, kind, what);
  if (kind == PtmEvDisable) begin
    ptm_configure(p, 1, ptm_ev_rx_delay[p], ptm_ev_tx_delay[p]);
    wait_cycles(16);
  end
  wait_cycles(PtmEvAnswerWait);
  ptm_ev_take(p, got);
  if (late != null) begin
    for (int i = got.size() - 1; i >= 0; i--) begin
      if (late.cycle != 0 && got[i].cycle > late.cycle) begin
        cal_scoreboard_pkg::fail($sformatf("%s: port %0d answered a Request whose beat was %0d cycles after X", what,
                                           p, late.cycle - x));
        got.delete(i);
      end
    end
  end
  req_at = r0.cycle;
  if (req_at == 0) $display("%s: Request not sent, X at cycle %0d", what, x);
  else $display("%s: Request beat at cycle %0d, X at %0d (%0d after the beat), %0d Responses", what, req_at, x,
                longint'(x) - longint'(req_at), got.size());

  // Which outcomes the specification allows for this beat
  must_answer = req_at != 0 && req_at + 40 <= x;
  case (kind)
    PtmEvLinkDown: must_not_answer = req_at >= x;
    PtmEvContain:  must_not_answer = req_at > trigger.cycle;
    PtmEvDisable:  must_not_answer = req_at >= x + 8;
    default:       must_not_answer = 0;
  endcase
  // The receive unit takes no beat in the first cycle with link up low, nor
  // any beat after the trigger's last beat
  counted = req_at != 0;
  if (kind == PtmEvLinkDown && req_at >= x) counted = 0;
  if (kind == PtmEvContain && req_at > trigger.cycle) counted = 0;

  // The Request that met the event
  if (got.size() > (req_at != 0)) begin
    cal_scoreboard_pkg::fail($sformatf("%s: port %0d sent %0d Responses for %0d Requests", what, p, got.size(),
                                       req_at != 0));
  end else if (got.size() == 1) begin
    ptm_ev_answered++;
    resp_at = got[0].cycle;
    ptm_ev_decode(p, got[0], what, has_data, master, payload);
    if (must_not_answer) begin
      cal_scoreboard_pkg::fail($sformatf("%s: port %0d answered at cycle %0d a Request whose beat was at %0d, X %0d",
                                         what, p, resp_at, req_at, x));
    end else if (has_data) begin
      // Formed before the event, exactly, in the base of the Request's beat
      bit [63:0] t2 = ptm_ev_ns(64'(longint'(req_at) + base_before)) - 64'(ptm_ev_rx_delay[p]);
      if (!ctx_before || (kind == PtmEvLoad && req_at >= x)) begin
        cal_scoreboard_pkg::fail($sformatf("%s: port %0d answered the Request at cycle %0d with a ResponseD", what, p,
                                           req_at));
      end else if (master != t2 || payload != ptm_ev_delay_of(t2_before, t3_before)) begin
        cal_scoreboard_pkg::fail($sformatf("%s: port %0d ResponseD master time %0d payload %0d, expected %0d %0d",
                                           what, p, master, payload, t2, ptm_ev_delay_of(t2_before, t3_before)));
      end
    end else begin
      ptm_ev_answered_late++;
      if (must_answer) begin
        cal_scoreboard_pkg::fail($sformatf({"%s: port %0d answered the Request at cycle %0d, %0d cycles before X, ",
                                            "with a Response without data"}, what, p, req_at, x - req_at));
      end
    end
  end else if (req_at != 0) begin
    ptm_ev_dropped++;
    if (must_answer || (kind == PtmEvLoad && req_at >= x)) begin
      cal_scoreboard_pkg::fail($sformatf("%s: port %0d never answered the Request at cycle %0d, X at %0d", what, p,
                                         req_at, x));
    end
  end

  // Only an answer without data pushed after the event may have completed a
  // dialog; after a load its Request's beat must be in the new base
  ptm_status(p, context_valid, pending, response_queued);
  ptm_ev_ctx_valid[p] = 0;
  if (context_valid) begin
    if (got.size() != 1 || has_data) begin
      cal_scoreboard_pkg::fail($sformatf("%s: port %0d context valid after X with no dialog completed since", what,
                                         p));
    end else if (kind == PtmEvLoad && req_at < x) begin
      cal_scoreboard_pkg::fail($sformatf("%s: port %0d stored the pair of the Request at %0d, before the load at %0d",
                                         what, p, req_at, x));
    end else begin
      ptm_ev_stored_late++;
      ptm_ev_ctx_valid[p] = 1;
      ptm_ev_last_t2[p] = ptm_ev_ns(64'(longint'(req_at) + (req_at >= x ? ptm_ev_base : base_before)))
                          - 64'(ptm_ev_rx_delay[p]);
      ptm_ev_last_t3[p] = ptm_ev_t3(p, resp_at);
    end
  end else if (kind == PtmEvLoad && req_at >= x) begin
    cal_scoreboard_pkg::fail($sformatf("%s: port %0d did not store the pair of the Request at cycle %0d after the load",
                                       what, p, req_at));
  end
  ptm_ev_check_state(p, {what, " after the event"});

  // The next answer follows the context as the event left it; the one after has data
  ptm_ev_dialog(p, {what, " next dialog"}, req_at, resp_at);
  ptm_ev_dialog(p, {what, " later dialog"}, req_at, resp_at);
  if (req_at != 0 && !counted) begin
    ptm_ev_not_counted++;
    what = $sformatf("%s (Request beat at X %s %0d, not taken, is not counted)", what, req_at < x ? "-" : "+",
                     req_at < x ? x - req_at : req_at - x);
  end
  ptm_ev_check_counts(p, what, counted + (late != null && late.cycle != 0) + 2, got.size() + 2,
                      (kind == PtmEvLinkDown || kind == PtmEvContain) && got.size() == 0 && counted);
endtask

// Offsets around the Request's beat, around its Response's start beat and at
// the 40-cycle bound
function automatic void ptm_ev_offsets(longint unsigned latency, ref int offsets[$]);
  offsets.delete();
  for (int o = -9; o <= 8; o++) offsets.push_back(o);
  for (int o = int'(latency) - 4; o <= int'(latency) + 8; o++) if (o > 8) offsets.push_back(o);
  for (int o = 38; o <= 41; o++) if (o > int'(latency) + 8) offsets.push_back(o);
endfunction
