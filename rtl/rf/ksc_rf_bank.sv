// Register-file bank

module ksc_rf_bank
  import ksc_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic       [NumParts-1:0][BlockCountW-1:0] region_base_i,
    input  logic       [NumParts-1:0][BlockCountW-1:0] region_limit_i,
    input  rf_rd_req_t                                 rd_req_i,
    input  logic                                       rd_allow_i,
    input  logic                                       maint_rd_i,
    input  logic       [    RowW-1:0]                  maint_row_i,
    input  rf_wr_t                                     wr_i,
    input  logic                                       wr_allow_i,
    input  logic                                       clear_i,
    input  logic       [    RowW-1:0]                  clear_row_i,
    input  logic                                       raw_i,
    input  logic       [    RowW-1:0]                  raw_row_i,
    input  logic       [   LaneW-1:0]                  raw_word_i,
    input  logic       [    EccW-1:0]                  raw_flip_i,
    input  logic                                       held_i,
    input  logic       [    RowW-1:0]                  held_row_i,
    input  mask_t                                      held_mask_i,
    input  warp_data_t                                 held_data_i,
    output logic                                       rsp_valid_o,
    output logic                                       rsp_maint_o,
    output logic       [    RowW-1:0]                  rsp_row_o,
    output part_t                                      rsp_part_o,
    output logic                                       rsp_owned_o,
    output part_t                                      rsp_owner_o,
    output logic                                       rsp_dirty_o,
    output logic                                       rsp_replaced_o,
    output warp_data_t                                 rsp_data_o,
    output mask_t                                      rsp_single_o,
    output mask_t                                      rsp_double_o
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
    logic [RowW-1:0] row;
    mask_t           mask;
    warp_data_t      data;
    logic            raw;
    logic [EccW-1:0] raw_flip;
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

  // Read and write of this cycle after the port selection
  logic rd_valid;
  logic [RowW-1:0] rd_row;
  part_t rd_part;
  logic take_port;
  logic take_held;
  logic wr_valid;
  logic [RowW-1:0] wr_row;
  mask_t wr_mask;
  warp_data_t wr_data;
  logic wr_raw;
  logic wr_full;

  // Take a maintenance read ahead of the collector
  assign rd_valid = maint_rd_i || (rd_req_i.valid && rd_allow_i);
  assign rd_row = maint_rd_i ? maint_row_i : rd_req_i.row;
  assign rd_part = maint_rd_i ? '0 : rd_req_i.part;

  // Pick the write source. The sweep and the injection close the port. A held scrub write-back gives
  // way to a port write of the same cycle and is offered again in the next.
  assign take_port = wr_allow_i && wr_i.valid;
  assign take_held = held_i && !take_port;
  assign wr_valid = clear_i || raw_i || take_port || take_held;

  always_comb begin
    wr_row  = held_row_i;
    wr_mask = held_mask_i;
    wr_data = held_data_i;
    wr_raw  = 1'b0;
    if (clear_i) begin
      wr_row  = clear_row_i;
      wr_mask = '1;
      wr_data = '0;
    end else if (raw_i) begin
      wr_row  = raw_row_i;
      wr_mask = mask_t'(1) << raw_word_i;
      wr_data = '0;
      wr_raw  = 1'b1;
    end else if (take_port) begin
      wr_row  = wr_i.row;
      wr_mask = wr_i.mask;
      wr_data = wr_i.data;
    end
  end

  assign wr_full = wr_valid && (wr_mask == '1);

  // Capture the read request
  always_comb begin
    addr_d = '0;
    addr_d.valid = rd_valid;
    addr_d.maint = maint_rd_i;
    addr_d.row = rd_row;
    addr_d.part = rd_part;
    addr_d.dirty = wr_valid && (wr_row == rd_row);
    addr_d.replaced = wr_full && (wr_row == rd_row);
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
    dec_d.dirty = addr_q.dirty || (wr_valid && (wr_row == addr_q.row));
    dec_d.replaced = addr_q.replaced || (wr_full && (wr_row == addr_q.row));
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
      wr_valid_q <= wr_valid;
    end
  end

  // Hold the write payload
  always_ff @(posedge clk_i) begin
    if (wr_valid) begin
      wr_q.row <= wr_row;
      wr_q.mask <= wr_mask;
      wr_q.data <= wr_data;
      wr_q.raw <= wr_raw;
      wr_q.raw_flip <= raw_flip_i;
    end
  end

  // Encode each lane, or flip bits of the stored code word for an injection. The injection read left
  // that word at the RAM output, and it is still there in the encode cycle, because the held bank
  // makes no read in between.
  for (genvar l = 0; l < WarpSize; l++) begin : g_enc
    logic [EccW-1:0] code;

    ksc_secded_enc u_enc (
        .data_i(wr_q.data[l]),
        .code_o(code)
    );

    assign ram_wr_data[l*EccW+:EccW] = wr_q.raw ? (ram_rd_data[l*EccW+:EccW] ^ wr_q.raw_flip) : code;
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

  // Writes in the decode cycle itself are added by the control block, so that no path runs from a
  // write input to these outputs
  assign rsp_valid_o = dec_q.valid;
  assign rsp_maint_o = dec_q.maint;
  assign rsp_row_o = dec_q.row;
  assign rsp_part_o = dec_q.part;
  assign rsp_owned_o = dec_q.owned;
  assign rsp_owner_o = dec_q.owner;
  assign rsp_dirty_o = dec_q.dirty;
  assign rsp_replaced_o = dec_q.replaced;

  `KSC_ASSERT_KNOWN(ReadValidKnown, rd_valid)
  `KSC_ASSERT_KNOWN(WriteValidKnown, wr_valid)
  `KSC_ASSERT(ReadAllowed, rd_req_i.valid |-> rd_allow_i)
  `KSC_ASSERT(MaintenanceReadClosesPort, maint_rd_i |-> !rd_allow_i)
  `KSC_ASSERT(WriteAllowed, wr_i.valid |-> wr_allow_i)
  `KSC_ASSERT(SweepAndInjectionClosePort, (clear_i || raw_i) |-> !wr_allow_i)
  `KSC_ASSERT(HeldWithOpenPort, held_i |-> wr_allow_i)
  `KSC_ASSERT(OneWriteSource, wr_valid |-> $onehot({clear_i, raw_i, take_port, take_held}))
  `KSC_ASSERT(RawReadHeld, wr_raw |-> !addr_q.valid)
  `KSC_ASSERT_IF(DecodedDataKnown, dec_q.valid, !$isunknown(ram_rd_data))

endmodule
