// Linked free list of the completion payload beats, which lets completions free their beats in any order.
`include "cal_assert.svh"

module cal_rx_beat_list
  import cal_pkg::*;
#(
    parameter int unsigned Beats = RxCplBeats,
    localparam int unsigned BeatWidth = $clog2(Beats)
) (
    input logic clk_i,
    input logic rst_ni,

    // TLP IN RECEPTION
    input  logic                 take_i,       // one of its payload beats is written
    output logic [BeatWidth-1:0] take_beat_o,  // where that beat goes
    input  logic                 commit_i,     // it is queued with the beats it took
    input  logic                 cancel_i,     // it is dropped, and its beats go back
    output logic [BeatWidth-1:0] last_beat_o,  // its last beat so far, this cycle's included

    // BEATS OF A QUEUED COMPLETION THAT LEFT
    input logic                 free_i,
    input logic [BeatWidth-1:0] free_first_i,
    input logic [BeatWidth-1:0] free_last_i,

    // READ
    input  rx_cpl_rd_t                 rd_i,
    output logic       [BeatWidth-1:0] rd_beat_o
);

  localparam int unsigned MaxCplBeats = 16;  // 512 bytes

  `CAL_STATIC_ASSERT((Beats & (Beats - 1)) == 0, "beat count not a power of two")

  // LINKS AND FREE LIST
  // Every beat links to the next one of its list. A TLP takes free beats from
  // the head in order, so its beats are linked as they are written. Once the
  // list runs empty the tail register keeps the last beat taken, and the next
  // beats appended are linked behind it, so a TLP that took that beat finds
  // its next beat through the link as well.
  logic [Beats-1:0][BeatWidth-1:0] next_q;
  logic [BeatWidth-1:0] head_q;
  logic [BeatWidth-1:0] tail_q;
  logic empty_q;

  // Beats of the TLP in reception
  logic taken_q;
  logic [BeatWidth-1:0] first_q;
  logic [BeatWidth-1:0] last_q;
  logic give_back;

  assign take_beat_o = head_q;
  assign last_beat_o = take_i ? head_q : last_q;
  assign give_back   = cancel_i && taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= 1'b0;
      first_q <= '0;
      last_q  <= '0;
    end else if (commit_i || cancel_i) begin
      taken_q <= 1'b0;
    end else if (take_i) begin
      taken_q <= 1'b1;
      last_q  <= head_q;
      if (!taken_q) begin
        first_q <= head_q;
      end
    end
  end

  // One beat taken from the head, or the cancelled TLP's beats put back ahead
  // of it, then the freed beats appended behind the tail
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int beat = 0; beat < Beats; beat++) begin
        next_q[beat] <= BeatWidth'(beat + 1);
      end
      head_q  <= '0;
      tail_q  <= BeatWidth'(Beats - 1);
      empty_q <= 1'b0;
    end else begin
      logic [BeatWidth-1:0] head;
      logic [BeatWidth-1:0] tail;
      logic empty;

      head  = head_q;
      tail  = tail_q;
      empty = empty_q;

      if (take_i) begin
        if (head_q == tail_q) begin
          empty = 1'b1;
        end else begin
          head = next_q[head_q];
        end
      end else if (give_back) begin
        if (!empty) begin
          next_q[last_q] <= head;
        end else begin
          tail = last_q;
        end
        head  = first_q;
        empty = 1'b0;
      end

      if (free_i) begin
        next_q[tail] <= free_first_i;
        tail = free_last_i;
        if (empty) begin
          head = free_first_i;
        end
        empty = 1'b0;
      end

      head_q  <= head;
      tail_q  <= tail;
      empty_q <= empty;
    end
  end

  // READ WALK
  logic [BeatWidth-1:0] rd_prev_q;

  assign rd_beat_o = rd_i.follow ? next_q[rd_prev_q] : rd_i.addr[BeatWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_prev_q <= '0;
    end else if (rd_i.en) begin
      rd_prev_q <= rd_beat_o;
    end
  end

  // ASSERTIONS
  // Free beats, counted in simulation only
`ifndef SYNTHESIS
  int unsigned free_count;
  int unsigned chain_count;
  int unsigned reception_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count <= Beats;
      reception_count <= 0;
    end else begin
      free_count <= free_count - 32'(take_i) + (give_back ? reception_count : 0) +
          (free_i ? chain_count : 0);
      if (commit_i || cancel_i) begin
        reception_count <= 0;
      end else if (take_i) begin
        reception_count <= reception_count + 1;
      end
    end
  end

  // Length of the chain being freed, by its links, up to one more than the
  // longest completion
  always_comb begin
    logic [BeatWidth-1:0] beat;
    beat = free_first_i;
    chain_count = 1;
    for (int step = 0; step < MaxCplBeats; step++) begin
      if (beat != free_last_i) begin
        beat = next_q[beat];
        chain_count = chain_count + 1;
      end
    end
  end

  `CAL_ASSERT(beats_take_free, take_i |-> !empty_q && (free_count != 0))
  `CAL_ASSERT(beats_empty_count, empty_q == (free_count == 0))
  `CAL_ASSERT(beats_count_fits, free_count <= Beats)
  `CAL_ASSERT(beats_chain_short, free_i |-> chain_count <= MaxCplBeats)
`endif
  `CAL_ASSERT(beats_no_take_at_cancel, !(take_i && cancel_i))
  `CAL_COVER(beats_cover_empty, take_i && (head_q == tail_q))
  `CAL_COVER(beats_cover_give_back, give_back && free_i)

endmodule
