// Proof harness showing that a met fence snapshot has every earlier write completed.
module fence_harness
  import cal_pkg::*;
#(
    parameter  int unsigned NumDest   = 4,
    parameter  int unsigned NumSnap   = 2,
    localparam int unsigned DestWidth = $clog2(NumDest)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 issue_i,
    input logic [DestWidth-1:0] issue_dest_i,
    input logic [  NumDest-1:0] done_i,
    input logic [  NumSnap-1:0] snap_take_i,
    input logic [  NumSnap-1:0] snap_done_i
);

  localparam int unsigned GhostWidth = 8;

  logic [NumDest-1:0] clear;
  logic [NumDest-1:0] room;
  logic [NumSnap-1:0] snap_met;

  cal_order_fence #(
      .NumDest(NumDest),
      .NumSnap(NumSnap)
  ) u_fence (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .issue_i     (issue_i),
      .issue_dest_i(issue_dest_i),
      .done_i      (done_i),
      .clear_o     (clear),
      .room_o      (room),
      .snap_take_i (snap_take_i),
      .snap_done_i (snap_done_i),
      .snap_met_o  (snap_met)
  );

  // GHOST COUNTS
  // Writes in flight per destination, and per snapshot the writes issued
  // before the snapshot was taken that still lack their completion.
  logic [NumDest-1:0][GhostWidth-1:0] open_q;
  logic [NumSnap-1:0][NumDest-1:0][GhostWidth-1:0] before_q;
  logic [NumSnap-1:0] held_q;
  logic past_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      before_q <= '0;
      held_q <= '0;
      past_reset_q <= 1'b0;
    end else begin
      past_reset_q <= 1'b1;
      for (int unsigned d = 0; d < NumDest; d++) begin
        open_q[d] <= open_q[d] + GhostWidth'(issue_i && (issue_dest_i == DestWidth'(d)))
            - GhostWidth'(done_i[d]);
      end
      for (int unsigned k = 0; k < NumSnap; k++) begin
        held_q[k] <= snap_take_i[k] && !snap_done_i[k];
        for (int unsigned d = 0; d < NumDest; d++) begin
          if (!snap_take_i[k]) begin
            before_q[k][d] <= '0;
          end else if (!held_q[k]) begin
            before_q[k][d] <= open_q[d] - GhostWidth'(done_i[d]);
          end else if (done_i[d] && (before_q[k][d] != '0)) begin
            before_q[k][d] <= before_q[k][d] - 1'b1;
          end
        end
      end
    end
  end

  // RESET
  // The proof starts in reset, and only this register has an initial value.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // INPUT CONTRACT
  always_comb begin
    if (rst_ni) begin
      // The ingress issues only into room, and a destination completes only
      // writes that were issued to it, oldest first.
      assume (!issue_i || room[issue_dest_i]);
      assume (32'(issue_dest_i) < NumDest);
      for (int unsigned d = 0; d < NumDest; d++) begin
        assume (!done_i[d] || (open_q[d] != '0));
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_ni && past_reset_q) begin
      cover (snap_take_i[0] && held_q[0] && snap_met[0] && (before_q[0] == '0) && !clear[0]);
    end
  end

  // INDUCTION STRENGTHENING
  always_comb begin
    if (rst_ni && past_reset_q) begin
      for (int unsigned d = 0; d < NumDest; d++) begin
        assert (open_q[d] == u_fence.issued_q[d] - u_fence.done_q[d]);
        assert (open_q[d] < GhostWidth'(128));
      end
      for (int unsigned k = 0; k < NumSnap; k++) begin
        assert (held_q[k] == u_fence.snap_valid_q[k]);
        for (int unsigned d = 0; d < NumDest; d++) begin
          if (held_q[k]) begin
            assert (before_q[k][d] <= open_q[d]);
            if (before_q[k][d] != '0) begin
              assert (before_q[k][d] == u_fence.snap_q[k][d] - u_fence.done_q[d]);
            end
            if (u_fence.met_q[k][d]) begin
              assert (before_q[k][d] == '0);
            end
          end
        end
      end
    end
  end

  // PROPERTY
  // A destination reported clear has no write in flight, and a met snapshot
  // has none left that was issued before it.
  always_comb begin
    if (rst_ni && past_reset_q) begin
      for (int unsigned d = 0; d < NumDest; d++) begin
        if (clear[d]) begin
          assert (open_q[d] == '0);
        end
      end
      for (int unsigned k = 0; k < NumSnap; k++) begin
        if (snap_take_i[k] && snap_met[k]) begin
          for (int unsigned d = 0; d < NumDest; d++) begin
            assert (held_q[k] ? (before_q[k][d] == '0) : (open_q[d] == '0));
          end
        end
      end
    end
  end

endmodule
