// Type 1 configuration header of one root port, written from APB and from ECAM.
`include "cal_assert.svh"

module cal_regs_type1
  import cal_pkg::*;
#(
    parameter logic [15:0] VendorId = 16'h0000,
    parameter logic [15:0] DeviceId = 16'h0000,
    parameter logic [7:0] RevisionId = 8'h00,
    localparam int unsigned HdrWords = 16,
    localparam int unsigned HdrIdxWidth = $clog2(HdrWords)
) (
    input logic clk_i,
    input logic rst_ni,

    // APB WRITE
    input logic apb_we_i,
    input logic [HdrIdxWidth-1:0] apb_idx_i,
    input logic [31:0] apb_wdata_i,
    input logic [3:0] apb_be_i,

    // ECAM WRITE
    input logic cfg_we_i,
    input logic [HdrIdxWidth-1:0] cfg_idx_i,
    input logic [31:0] cfg_wdata_i,
    input logic [3:0] cfg_be_i,

    // READ VALUES AND DECODED FIELDS
    output logic [HdrWords-1:0][31:0] hdr_o,
    output logic mem_space_en_o,
    output logic bus_master_en_o,
    output logic [7:0] pri_bus_o,
    output logic [7:0] sec_bus_o,
    output logic [7:0] sub_bus_o,
    output logic [31:20] mem_base_o,
    output logic [31:20] mem_limit_o,
    output logic [63:20] pref_base_o,
    output logic [63:20] pref_limit_o
);

  // HEADER LAYOUT
  localparam int unsigned DwId = 0;
  localparam int unsigned DwCommand = 1;
  localparam int unsigned DwClass = 2;
  localparam int unsigned DwHeaderType = 3;
  localparam int unsigned DwBus = 6;
  localparam int unsigned DwMem = 8;
  localparam int unsigned DwPref = 9;
  localparam int unsigned DwPrefBaseUpper = 10;
  localparam int unsigned DwPrefLimitUpper = 11;
  localparam int unsigned DwBridgeControl = 15;

  localparam logic [23:0] ClassBridge = 24'h060400;
  localparam logic [6:0] HeaderLayoutType1 = 7'h01;
  localparam logic [3:0] PrefAddr64 = 4'h1;

  // Command: memory space, bus master, parity error response, SERR, interrupt disable
  localparam logic [31:0] CommandMask = 32'h0000_0546;
  // Bridge control: parity error response, SERR, secondary bus reset; interrupt line
  localparam logic [31:0] BridgeControlMask = 32'h0043_00FF;

  function automatic logic [HdrWords-1:0][31:0] write_masks();
    logic [HdrWords-1:0][31:0] masks;
    masks = '0;
    masks[DwCommand] = CommandMask;
    masks[DwHeaderType] = 32'h0000_00FF;
    masks[DwBus] = 32'h00FF_FFFF;
    masks[DwMem] = 32'hFFF0_FFF0;
    masks[DwPref] = 32'hFFF0_FFF0;
    masks[DwPrefBaseUpper] = 32'hFFFF_FFFF;
    masks[DwPrefLimitUpper] = 32'hFFFF_FFFF;
    masks[DwBridgeControl] = BridgeControlMask;
    return masks;
  endfunction

  function automatic logic [HdrWords-1:0][31:0] fixed_values();
    logic [HdrWords-1:0][31:0] values;
    values = '0;
    values[DwId] = {DeviceId, VendorId};
    values[DwClass] = {ClassBridge, RevisionId};
    values[DwHeaderType] = {8'h00, 1'b0, HeaderLayoutType1, 16'h0000};
    values[DwPref] = {12'h000, PrefAddr64, 12'h000, PrefAddr64};
    return values;
  endfunction

  localparam logic [HdrWords-1:0][31:0] WriteMask = write_masks();
  localparam logic [HdrWords-1:0][31:0] FixedValue = fixed_values();

  function automatic logic [31:0] byte_merge(logic [31:0] old_value, logic [31:0] new_value,
                                             logic [3:0] be, logic [31:0] mask);
    logic [31:0] result;
    for (int unsigned lane = 0; lane < 4; lane++) begin
      for (int unsigned bit_idx = 0; bit_idx < 8; bit_idx++) begin
        result[lane*8+bit_idx] = (be[lane] && mask[lane*8+bit_idx]) ?
            new_value[lane*8+bit_idx] : old_value[lane*8+bit_idx];
      end
    end
    return result;
  endfunction

  // WRITABLE STORAGE
  // An ECAM write is applied after an APB write to the same dword in one cycle.
  logic [HdrWords-1:0][31:0] hdr_d;
  logic [HdrWords-1:0][31:0] hdr_q;

  always_comb begin
    hdr_d = hdr_q;
    if (apb_we_i) begin
      hdr_d[apb_idx_i] = byte_merge(hdr_d[apb_idx_i], apb_wdata_i, apb_be_i, WriteMask[apb_idx_i]);
    end
    if (cfg_we_i) begin
      hdr_d[cfg_idx_i] = byte_merge(hdr_d[cfg_idx_i], cfg_wdata_i, cfg_be_i, WriteMask[cfg_idx_i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_q <= '0;
    end else begin
      hdr_q <= hdr_d;
    end
  end

  // READ VALUES
  for (genvar word = 0; word < HdrWords; word++) begin : gen_read
    assign hdr_o[word] = (hdr_q[word] & WriteMask[word]) | FixedValue[word];
  end

  // DECODED FIELDS
  assign mem_space_en_o = hdr_o[DwCommand][1];
  assign bus_master_en_o = hdr_o[DwCommand][2];
  assign pri_bus_o = hdr_o[DwBus][7:0];
  assign sec_bus_o = hdr_o[DwBus][15:8];
  assign sub_bus_o = hdr_o[DwBus][23:16];
  assign mem_base_o = hdr_o[DwMem][15:4];
  assign mem_limit_o = hdr_o[DwMem][31:20];
  assign pref_base_o = {hdr_o[DwPrefBaseUpper], hdr_o[DwPref][15:4]};
  assign pref_limit_o = {hdr_o[DwPrefLimitUpper], hdr_o[DwPref][31:20]};

  `CAL_ASSERT_KNOWN(type1_apb_we_known, apb_we_i)
  `CAL_ASSERT_KNOWN(type1_cfg_we_known, cfg_we_i)
  `CAL_ASSERT_KNOWN(type1_apb_idx_known, apb_idx_i, apb_we_i)
  `CAL_ASSERT_KNOWN(type1_cfg_idx_known, cfg_idx_i, cfg_we_i)

endmodule
