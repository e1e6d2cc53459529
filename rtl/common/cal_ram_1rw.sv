// Single-port RAM wrapper. Read data appears one cycle after a read.
module cal_ram_1rw #(
    parameter int unsigned Width = 256,
    parameter int unsigned Depth = 256,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 en_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  localparam int unsigned FlopLimitBits = 4096;

  if (Width * Depth <= FlopLimitBits) begin : gen_flops
    logic [Depth-1:0][Width-1:0] storage_q;
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        storage_q[addr_i] <= wdata_i;
      end
      if (en_i && !we_i) begin
        rdata_q <= storage_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macros
    // Tiles of the PDK's 256-bit single-port macro, 256 deep or 64 deep
    localparam int unsigned TileDepth = (Depth > 64) ? 256 : 64;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned TileWidth = 256;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Columns*TileWidth-1:0] wdata_wide;
    logic [Rows-1:0][Columns*TileWidth-1:0] rdata_rows;
    logic [RowWidth-1:0] read_row_q;

    assign wdata_wide = (Columns * TileWidth)'(wdata_i);

    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic row_en;

      if (Rows > 1) begin : gen_select
        assign row_en = en_i && (addr_i[AddrWidth-1:TileAddrWidth] == RowWidth'(row));
      end else begin : gen_single
        assign row_en = en_i;
      end

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        if (TileDepth == 256) begin : gen_256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(TileAddrWidth'(addr_i)),
              .wd_in  (wdata_wide[column*TileWidth+:TileWidth]),
              .rd_out (rdata_rows[row][column*TileWidth+:TileWidth])
          );
        end else begin : gen_64
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(TileAddrWidth'(addr_i)),
              .wd_in  (wdata_wide[column*TileWidth+:TileWidth]),
              .rd_out (rdata_rows[row][column*TileWidth+:TileWidth])
          );
        end
      end
    end

    if (Rows > 1) begin : gen_row_select
      always_ff @(posedge clk_i) begin
        if (en_i && !we_i) begin
          read_row_q <= addr_i[AddrWidth-1:TileAddrWidth];
        end
      end
    end else begin : gen_row_fixed
      assign read_row_q = '0;
    end

    assign rdata_o = rdata_rows[read_row_q][Width-1:0];
  end

endmodule
