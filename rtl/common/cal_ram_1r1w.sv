// One-read one-write RAM wrapper. Read data appears one cycle after re_i.
`include "cal_assert.svh"

module cal_ram_1r1w #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o
);

  localparam int unsigned FlopLimitBits = 4096;

  if (Width * Depth <= FlopLimitBits) begin : gen_flops
    logic [Depth-1:0][Width-1:0] storage_q;
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        storage_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= storage_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macros
    // Tiles of the PDK's register-file macros: 128 x 64 where the depth
    // allows, then 64 x 64, and 32 x 46 for 32 entries or fewer.
    localparam int unsigned TileDepth = (Depth > 64) ? 128 : (Depth > 32) ? 64 : 32;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned TileWidth = (TileDepth == 32) ? 46 : 64;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Columns*TileWidth-1:0] wdata_wide;
    logic [Rows-1:0][Columns*TileWidth-1:0] rdata_rows;
    logic [RowWidth-1:0] read_row_q;

    assign wdata_wide = (Columns * TileWidth)'(wdata_i);

    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic row_we;
      logic row_re;

      if (Rows > 1) begin : gen_select
        assign row_we = we_i && (waddr_i[AddrWidth-1:TileAddrWidth] == RowWidth'(row));
        assign row_re = re_i && (raddr_i[AddrWidth-1:TileAddrWidth] == RowWidth'(row));
      end else begin : gen_single
        assign row_we = we_i;
        assign row_re = re_i;
      end

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        if (TileDepth == 128) begin : gen_128
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (TileAddrWidth'(raddr_i)),
              .rdata_out(rdata_rows[row][column*TileWidth+:TileWidth]),
              .wen_in   (row_we),
              .waddr_in (TileAddrWidth'(waddr_i)),
              .wdata_in (wdata_wide[column*TileWidth+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}})
          );
        end else if (TileDepth == 64) begin : gen_64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (TileAddrWidth'(raddr_i)),
              .rdata_out(rdata_rows[row][column*TileWidth+:TileWidth]),
              .wen_in   (row_we),
              .waddr_in (TileAddrWidth'(waddr_i)),
              .wdata_in (wdata_wide[column*TileWidth+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}})
          );
        end else begin : gen_32
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (TileAddrWidth'(raddr_i)),
              .rdata_out(rdata_rows[row][column*TileWidth+:TileWidth]),
              .wen_in   (row_we),
              .waddr_in (TileAddrWidth'(waddr_i)),
              .wdata_in (wdata_wide[column*TileWidth+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}})
          );
        end
      end
    end

    if (Rows > 1) begin : gen_row_select
      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_row_q <= raddr_i[AddrWidth-1:TileAddrWidth];
        end
      end
    end else begin : gen_row_fixed
      assign read_row_q = '0;
    end

    assign rdata_o = rdata_rows[read_row_q][Width-1:0];
  end

endmodule
