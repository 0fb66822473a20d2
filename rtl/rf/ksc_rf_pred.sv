// Predicate file with parity

module ksc_rf_pred
  import ksc_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     rd_valid_i,
    input  slot_t                    rd_slot_i,
    output mask_t    [ NumPreds-1:0] rd_data_o,
    output logic                     rd_err_o,
    input  pred_wr_t [NumPredWr-1:0] wr_i,
    input  logic                     init_valid_i,
    input  slot_t                    init_slot_i
);

  `include "ksc_assert.svh"

  logic [NumSlots-1:0][NumPreds-1:0] parity_q, parity_d;
  logic [NumPreds-1:0] check;
  mask_t [NumSlots-1:0][NumPreds-1:0] pred_q, pred_d;

  // Apply lane writes and launch clears
  always_comb begin
    mask_t old_value;
    mask_t new_value;
    pred_d = pred_q;
    parity_d = parity_q;
    old_value = '0;
    new_value = '0;
    for (int p = 0; p < NumPredWr; p++) begin
      if (wr_i[p].valid) begin
        old_value = pred_q[wr_i[p].slot][wr_i[p].idx];
        new_value = (old_value & ~wr_i[p].mask) | (wr_i[p].value & wr_i[p].mask);
        pred_d[wr_i[p].slot][wr_i[p].idx] = new_value;
        // Update parity by the bits that change, so a bit already upset stays detectable
        parity_d[wr_i[p].slot][wr_i[p].idx] = parity_q[wr_i[p].slot][wr_i[p].idx] ^
                                              (^(old_value ^ new_value));
      end
    end
    if (init_valid_i) begin
      pred_d[init_slot_i]   = '0;
      parity_d[init_slot_i] = '0;
    end
  end

  // Leave the file without reset, because a warp launch clears its slot before any read of it
  always_ff @(posedge clk_i) begin
    pred_q   <= pred_d;
    parity_q <= parity_d;
  end

  // Read the slot with the writes and the clear of this cycle applied. A write leaves the parity
  // check of its predicate as it was, because the parity follows the lanes that change.
  always_comb begin
    for (int i = 0; i < NumPreds; i++) begin
      rd_data_o[i] = pred_q[rd_slot_i][i];
      check[i] = (^pred_q[rd_slot_i][i]) ^ parity_q[rd_slot_i][i];
      for (int p = 0; p < NumPredWr; p++) begin
        if (wr_i[p].valid && (wr_i[p].slot == rd_slot_i) && (int'(wr_i[p].idx) == i)) begin
          rd_data_o[i] = (pred_q[rd_slot_i][i] & ~wr_i[p].mask) | (wr_i[p].value & wr_i[p].mask);
        end
      end
      if (init_valid_i && (init_slot_i == rd_slot_i)) begin
        rd_data_o[i] = '0;
        check[i] = 1'b0;
      end
    end
  end

  assign rd_err_o = rd_valid_i && (|check);

  `KSC_ASSERT(
      WritePortsDistinct,
      !(wr_i[0].valid && wr_i[1].valid && (wr_i[0].slot == wr_i[1].slot) && (wr_i[0].idx == wr_i[1].idx)))
  `KSC_ASSERT_KNOWN(WriteValidKnown, {wr_i[0].valid, wr_i[1].valid, init_valid_i, rd_valid_i})

endmodule
