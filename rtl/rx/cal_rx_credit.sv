// Credit counters of one receive port and the credit return to the link.
`include "cal_assert.svh"

module cal_rx_credit
  import cal_pkg::*;
  import cal_rx_pkg::*;
#(
    parameter int unsigned PostedHdrs = RxPostedHdrs,
    parameter int unsigned NonPostedHdrs = RxNonPostedHdrs,
    parameter int unsigned CplHdrs = RxCplHdrs,
    parameter int unsigned PostedBeats = RxPostedBeats,
    parameter int unsigned CplBeats = RxCplBeats,
    localparam int unsigned ClassCodes = 4  // arrays indexed by a class code, one code unused
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              init_i,             // port enters normal, link up
    input  logic                              normal_up_i,
    input  logic                              take_i,             // a TLP starts within credits
    input  tlp_class_e                        take_cls_i,
    input  logic       [          11:0]       take_credits_i,
    input  logic                              eop_i,              // last beat of a TLP in credits
    input  logic                              eop_commit_i,
    input  tlp_class_e                        eop_cls_i,
    input  logic       [          11:0]       eop_credits_i,
    input  logic                              eop_unanswered_i,   // NP TLP dropped without a UR
    input  logic                              p_release_i,
    input  logic       [          11:0]       release_credits_i,
    // Posted and completion pops return nothing, their credits wait for the release
    // verilator lint_off UNUSEDSIGNAL
    input  logic       [           2:0]       pop_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                              cpl_release_i,      // payload credits return
    input  logic                              cpl_hdr_release_i,  // one header credit returns
    input  logic       [          11:0]       cpl_credits_i,
    input  logic                              syn_release_i,
    output logic       [ClassCodes-1:0][ 7:0] hdr_free_o,
    output logic       [ClassCodes-1:0][11:0] data_free_o,
    output fc_return_t                        fc_return_o
);

  // Initial credits. Data credits stay below the RAM size because every TLP
  // starts a new beat: N headers and D credits need at most (D + N) / 2 beats.
  localparam logic [7:0] InitPh = 8'(PostedHdrs);
  localparam logic [11:0] InitPd = 12'(2 * PostedBeats - PostedHdrs);
  localparam logic [7:0] InitNph = 8'(NonPostedHdrs);
  localparam logic [11:0] InitNpd = 12'd0;  // infinite, NP payload is discarded
  localparam logic [7:0] InitCplh = 8'(CplHdrs);
  localparam logic [11:0] InitCpld = 12'(2 * CplBeats - CplHdrs);

  `CAL_STATIC_ASSERT(
      (PostedBeats * 2 >= int'(InitPd) + int'(InitPh)) && (CplBeats * 2 >= int'(InitCpld) + int'(InitCplh)),
      "data RAM below the worst case of the advertised credits")

  logic [ClassCodes-1:0][7:0] hdr_free_q;
  logic [ClassCodes-1:0][11:0] data_free_q;
  fc_counts_t released;
  // NP data credits are infinite, so their consumed field stays unused
  // verilator lint_off UNUSEDSIGNAL
  fc_counts_t consumed;
  // verilator lint_on UNUSEDSIGNAL

  // RELEASED AND CONSUMED
  // Posted header and data credits return at the release, not at the pop,
  // because a host write's payload is read long after the pop. Holding the
  // header credit too keeps the popped and queued entries within 64 headers,
  // which the data RAM size relies on.
  logic [11:0] posted_release_credits;

  assign posted_release_credits = release_credits_i;

  always_comb begin
    released = '0;
    released.ph = 8'(p_release_i);
    released.pd = p_release_i ? posted_release_credits : '0;
    released.nph = 8'(pop_i[ClassNonPosted]) + 8'(syn_release_i);
    released.cplh = 8'(cpl_hdr_release_i);
    released.cpld = cpl_release_i ? cpl_credits_i : '0;

    // TLPs consumed without a commit return their credits at the last beat
    if (eop_i && !eop_commit_i && (eop_cls_i == ClassPosted)) begin
      released.ph = released.ph + 8'd1;
      released.pd = released.pd + eop_credits_i;
    end
    if (eop_i && (eop_cls_i == ClassNonPosted)) begin
      released.npd = eop_credits_i;
      released.nph = released.nph + 8'(eop_unanswered_i);
    end
    if (eop_i && !eop_commit_i && (eop_cls_i == ClassCpl)) begin
      released.cplh = released.cplh + 8'd1;
      released.cpld = released.cpld + eop_credits_i;
    end

    consumed = '0;
    if (take_i) begin
      unique case (take_cls_i)
        ClassPosted: begin
          consumed.ph = 8'd1;
          consumed.pd = take_credits_i;
        end
        ClassNonPosted: begin
          consumed.nph = 8'd1;
        end
        default: begin
          consumed.cplh = 8'd1;
          consumed.cpld = take_credits_i;
        end
      endcase
    end
  end

  // CREDIT RETURN
  fc_return_t fc_return_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fc_return_q <= '0;
    end else if (init_i) begin
      fc_return_q.init <= 1'b1;
      fc_return_q.count <= '{
          ph: InitPh,
          pd: InitPd,
          nph: InitNph,
          npd: InitNpd,
          cplh: InitCplh,
          cpld: InitCpld
      };
    end else begin
      fc_return_q.init  <= 1'b0;
      fc_return_q.count <= normal_up_i ? released : '0;
    end
  end

  // FREE COUNTS
  // The counts add the credits in the return register rather than those
  // released in this cycle, because the pop and release inputs arrive late
  // from the issue logic. The partner sees the same credits in the same
  // cycle, and a TLP that uses them is checked a cycle later behind the input
  // register, so the counts still cover every TLP the partner can send. The
  // initial advertisement is not added, because init_i loads the counts.
  // NP data credits are infinite, so their returned field stays unused.
  // verilator lint_off UNUSEDSIGNAL
  fc_counts_t returned;
  // verilator lint_on UNUSEDSIGNAL

  assign returned = fc_return_q.init ? '0 : fc_return_q.count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_free_q  <= '0;
      data_free_q <= '0;
    end else if (init_i) begin
      hdr_free_q[ClassPosted] <= InitPh;
      hdr_free_q[ClassNonPosted] <= InitNph;
      hdr_free_q[ClassCpl] <= InitCplh;
      data_free_q[ClassPosted] <= InitPd;
      data_free_q[ClassNonPosted] <= InitNpd;
      data_free_q[ClassCpl] <= InitCpld;
    end else begin
      hdr_free_q[ClassPosted] <= hdr_free_q[ClassPosted] + returned.ph - consumed.ph;
      hdr_free_q[ClassNonPosted] <= hdr_free_q[ClassNonPosted] + returned.nph - consumed.nph;
      hdr_free_q[ClassCpl] <= hdr_free_q[ClassCpl] + returned.cplh - consumed.cplh;
      data_free_q[ClassPosted] <= data_free_q[ClassPosted] + returned.pd - consumed.pd;
      data_free_q[ClassCpl] <= data_free_q[ClassCpl] + returned.cpld - consumed.cpld;
    end
  end

  assign fc_return_o = fc_return_q;

  assign hdr_free_o  = hdr_free_q;
  assign data_free_o = data_free_q;

  // ASSERTIONS
  `CAL_ASSERT(rx_credit_unanswered_np, eop_i && eop_unanswered_i |-> (eop_cls_i == ClassNonPosted))
  `CAL_ASSERT(rx_credit_nph_bound, hdr_free_q[ClassNonPosted] <= InitNph)

endmodule
