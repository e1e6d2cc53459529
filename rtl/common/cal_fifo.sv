// Synchronous FIFO in flops, with a registered count.
`include "cal_assert.svh"

module cal_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  push_i,
    input  logic [     Width-1:0] push_data_i,
    output logic                  full_o,
    input  logic                  pop_i,
    output logic [     Width-1:0] pop_data_o,
    output logic                  empty_o,
    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic [Depth-1:0][Width-1:0] storage_q;
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic do_push;
  logic do_pop;

  assign do_push = push_i && !full_o;
  assign do_pop = pop_i && !empty_o;
  assign full_o = (count_q == CountWidth'(Depth));
  assign empty_o = (count_q == '0);
  assign count_o = count_q;
  assign pop_data_o = storage_q[read_ptr_q];

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (do_push) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (do_pop) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      count_q <= count_q + CountWidth'(do_push) - CountWidth'(do_pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (do_push) begin
      storage_q[write_ptr_q] <= push_data_i;
    end
  end

  `CAL_ASSERT(fifo_no_overflow, !(push_i && full_o && !pop_i))
  `CAL_ASSERT(fifo_no_underflow, !(pop_i && empty_o))

endmodule
