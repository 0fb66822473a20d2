// Register-file bank

module ksc_rf_bank
  import ksc_pkg::*;
(
  input  logic                                            clk_i,
  input  logic                                            rst_ni,
  input  logic       [     NumParts-1:0][BlockCountW-1:0] region_base_i,
  input  logic       [     NumParts-1:0][BlockCountW-1:0] region_limit_i,
  input  logic                                            rd_valid_i,
  input  logic       [         RowW-1:0]                  rd_row_i,
  input  part_t                                           rd_part_i,
  input  logic                                            rd_maint_i,
  input  logic                                            wr_valid_i,
  input  logic       [         RowW-1:0]                  wr_row_i,
  input  mask_t                                           wr_mask_i,
  input  warp_data_t                                      wr_data_i,
  input  logic                                            wr_raw_i,
  input  logic       [        LaneW-1:0]                  wr_raw_word_i,
  input  logic       [         EccW-1:0]                  wr_raw_code_i,
  output logic                                            rsp_valid_o,
  output logic                                            rsp_maint_o,
  output logic       [         RowW-1:0]                  rsp_row_o,
  output part_t                                           rsp_part_o,
  output logic                                            rsp_owned_o,
  output part_t                                           rsp_owner_o,
  output logic                                            rsp_dirty_o,
  output logic                                            rsp_replaced_o,
  output warp_data_t                                      rsp_data_o,
  output mask_t                                           rsp_single_o,
  output mask_t                                           rsp_double_o,
  output logic       [WarpSize*EccW-1:0]                  rsp_code_o
);

  `include "ksc_assert.svh"

  localparam int unsigned RowBits = WarpSize * EccW;
  localparam int unsigned BoundW = RowW + 1;

  typedef struct packed {
    logic            valid;
    logic            maint;
    logic [RowW-1:0] row;
    part_t           part;
    logic            dirty;
    logic            replaced;
    logic            owned;
    part_t           owner;
  } rd_stage_t;

  typedef struct packed {
    logic [RowW-1:0]  row;
    mask_t            mask;
    warp_data_t       data;
    logic             raw;
    logic [LaneW-1:0] raw_word;
    logic [EccW-1:0]  raw_code;
  } wr_stage_t;

  rd_stage_t addr_q, addr_d;
  rd_stage_t dec_q, dec_d;
  wr_stage_t wr_q;
  logic wr_valid_q;
  logic [RowBits-1:0] ram_rd_data;
  logic [RowBits-1:0] ram_wr_data;
  logic [RowBits-1:0] ram_wr_mask;
  logic owned;
  part_t owner;
  logic wr_full;

  assign wr_full = wr_valid_i && (wr_mask_i == '1);

  // Capture the read request
  always_comb begin
    addr_d = '0;
    addr_d.valid = rd_valid_i;
    addr_d.maint = rd_maint_i;
    addr_d.row = rd_row_i;
    addr_d.part = rd_part_i;
    addr_d.dirty = wr_valid_i && (wr_row_i == rd_row_i);
    addr_d.replaced = wr_full && (wr_row_i == rd_row_i);
  end

  // Find the partition whose region holds the row
  always_comb begin
    owned = 1'b0;
    owner = '0;
    for (int p = 0; p < NumParts; p++) begin
      if ((BoundW'(addr_q.row) >= {region_base_i[p], 1'b0}) &&
          (BoundW'(addr_q.row) < {region_limit_i[p], 1'b0})) begin
        owned = 1'b1;
        owner = part_t'(p);
      end
    end
  end

  // Carry the read into the decode stage
  always_comb begin
    dec_d = addr_q;
    dec_d.dirty = addr_q.dirty || (wr_valid_i && (wr_row_i == addr_q.row));
    dec_d.replaced = addr_q.replaced || (wr_full && (wr_row_i == addr_q.row));
    dec_d.owned = owned;
    dec_d.owner = owner;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q <= '0;
      dec_q <= '0;
      wr_valid_q <= 1'b0;
    end else begin
      addr_q <= addr_d;
      dec_q <= dec_d;
      wr_valid_q <= wr_valid_i;
    end
  end

  // Hold the write payload
  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      wr_q.row <= wr_row_i;
      wr_q.mask <= wr_mask_i;
      wr_q.data <= wr_data_i;
      wr_q.raw <= wr_raw_i;
      wr_q.raw_word <= wr_raw_word_i;
      wr_q.raw_code <= wr_raw_code_i;
    end
  end

  // Encode each lane, or take a raw code word for injection
  for (genvar l = 0; l < WarpSize; l++) begin : g_enc
    logic [EccW-1:0] code;

    ksc_secded_enc u_enc (
      .data_i(wr_q.data[l]),
      .code_o(code)
    );

    assign ram_wr_data[l*EccW+:EccW] = (wr_q.raw && (wr_q.raw_word == LaneW'(l))) ?
                                       wr_q.raw_code : code;
    assign ram_wr_mask[l*EccW+:EccW] = {EccW{wr_q.mask[l]}};
  end

  ksc_ram_1r1w #(
    .Width(RowBits),
    .Depth(BankRows)
  ) u_ram (
    .clk_i    (clk_i),
    .rd_en_i  (addr_q.valid),
    .rd_addr_i(addr_q.row),
    .rd_data_o(ram_rd_data),
    .wr_en_i  (wr_valid_q),
    .wr_addr_i(wr_q.row),
    .wr_data_i(ram_wr_data),
    .wr_mask_i(ram_wr_mask)
  );

  // Check and correct each lane
  for (genvar l = 0; l < WarpSize; l++) begin : g_dec
    ksc_secded_dec u_dec (
      .code_i      (ram_rd_data[l*EccW+:EccW]),
      .data_o      (rsp_data_o[l]),
      .err_single_o(rsp_single_o[l]),
      .err_double_o(rsp_double_o[l])
    );
  end

  assign rsp_valid_o = dec_q.valid;
  assign rsp_maint_o = dec_q.maint;
  assign rsp_row_o   = dec_q.row;
  assign rsp_part_o  = dec_q.part;
  assign rsp_owned_o = dec_q.owned;
  assign rsp_owner_o = dec_q.owner;
  assign rsp_dirty_o = dec_q.dirty || (wr_valid_i && (wr_row_i == dec_q.row));
  assign rsp_replaced_o = dec_q.replaced || (wr_full && (wr_row_i == dec_q.row));
  assign rsp_code_o  = ram_rd_data;

  `KSC_ASSERT_KNOWN(ReadValidKnown, rd_valid_i)
  `KSC_ASSERT_KNOWN(WriteValidKnown, wr_valid_i)
  `KSC_ASSERT_IF(RawWriteOneLane, wr_valid_i && wr_raw_i,
                 wr_mask_i == (mask_t'(1) << wr_raw_word_i))
  `KSC_ASSERT_IF(DecodedDataKnown, dec_q.valid, !$isunknown(ram_rd_data))

endmodule
