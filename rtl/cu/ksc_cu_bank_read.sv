// Collector bank read arbitration

`include "ksc_assert.svh"

module ksc_cu_bank_read
  import ksc_pkg::*;
  import ksc_cu_pkg::*;
#(
    parameter int unsigned Units = NumCu
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic       [   Units-1:0]                             busy_i,
    input  logic       [   Units-1:0]                             hold_i,
    input  logic       [NumBanks-1:0]                             blocked_i,
    input  part_t      [   Units-1:0]                             part_i,
    input  logic       [   Units-1:0][       GenW-1:0]            gen_i,
    input  operands_t  [   Units-1:0]                             need_i,
    input  logic       [   Units-1:0][NumOperands-1:0][BankW-1:0] bank_i,
    input  logic       [   Units-1:0][NumOperands-1:0][ RowW-1:0] row_i,
    input  logic       [   Units-1:0][      Units-1:0]            beats_i,
    output rf_rd_req_t [NumBanks-1:0]                             rf_rd_req_o,
    output read_tag_t  [NumBanks-1:0]                             granted_o,
    output read_tag_t  [NumBanks-1:0]                             returning_o,
    output logic       [NumBanks-1:0]                             read_hit_o,
    output operands_t  [   Units-1:0]                             fill_o,
    output logic       [   Units-1:0][NumOperands-1:0][BankW-1:0] fill_bank_o
);

  logic [NumBanks-1:0][Units-1:0] bank_req;
  logic [NumBanks-1:0][Units-1:0][RowW-1:0] bank_row;
  logic [NumBanks-1:0][Units-1:0][NumOperands-1:0] bank_operands;
  logic [NumBanks-1:0][Units-1:0] bank_grant;

  // Pick the first pending operand of each unit in each bank
  // Operands naming the same row ride on one read.
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int u = 0; u < Units; u++) begin
        bank_req[b][u] = 1'b0;
        bank_row[b][u] = '0;
        bank_operands[b][u] = '0;
        for (int k = NumOperands - 1; k >= 0; k--) begin
          if (need_i[u][k] && (bank_i[u][k] == BankW'(b))) begin
            bank_req[b][u] = busy_i[u] && !hold_i[u] && !blocked_i[b];
            bank_row[b][u] = row_i[u][k];
          end
        end
        for (int k = 0; k < NumOperands; k++) begin
          bank_operands[b][u][k] = need_i[u][k] && (bank_i[u][k] == BankW'(b)) &&
                                   (row_i[u][k] == bank_row[b][u]);
        end
      end
    end
  end

  // Grant each bank to its best-ranked requester
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_choose
    ksc_cu_choose #(
        .Units(Units)
    ) u_choose (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_req[b]),
        .wins_i (beats_i),
        .grant_o(bank_grant[b])
    );
  end

  // Drive the bank requests
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      rf_rd_req_o[b] = '0;
      granted_o[b]   = '0;
      for (int u = 0; u < Units; u++) begin
        if (bank_grant[b][u]) begin
          rf_rd_req_o[b].valid = 1'b1;
          rf_rd_req_o[b].row = bank_row[b][u];
          rf_rd_req_o[b].part = part_i[u];
          granted_o[b] = '{
              valid: 1'b1,
              unit: UnitIdW'(u),
              gen: gen_i[u],
              operands: bank_operands[b][u]
          };
        end
      end
    end
  end

  // Follow each read to its return two cycles later
  // A unit is never freed with a read in flight, so the allocation check is a second guard against
  // a kill race. It is made a cycle before the return to keep it off the operand write.
  read_tag_t [NumBanks-1:0] read1_q, read2_q;
  logic [NumBanks-1:0] read_hit_d;
  operands_t [Units-1:0] fill_d;
  logic [Units-1:0][NumOperands-1:0][BankW-1:0] fill_bank_d;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      read_hit_d[b] = 1'b0;
      for (int u = 0; u < Units; u++) begin
        if (read1_q[b].valid && (read1_q[b].unit == UnitIdW'(u)) && busy_i[u] &&
            (gen_i[u] == read1_q[b].gen)) begin
          read_hit_d[b] = 1'b1;
        end
      end
    end
    for (int u = 0; u < Units; u++) begin
      for (int k = 0; k < NumOperands; k++) begin
        fill_d[u][k] = 1'b0;
        fill_bank_d[u][k] = '0;
        for (int b = 0; b < NumBanks; b++) begin
          if (read1_q[b].valid && (read1_q[b].unit == UnitIdW'(u)) && read1_q[b].operands[k] &&
              busy_i[u] && (gen_i[u] == read1_q[b].gen)) begin
            fill_d[u][k] = 1'b1;
            fill_bank_d[u][k] = BankW'(b);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read1_q <= '0;
      read2_q <= '0;
      read_hit_o <= '0;
      fill_o <= '0;
      fill_bank_o <= '0;
    end else begin
      read1_q <= granted_o;
      read2_q <= read1_q;
      read_hit_o <= read_hit_d;
      fill_o <= fill_d;
      fill_bank_o <= fill_bank_d;
    end
  end

  assign returning_o = read2_q;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_check
    `KSC_ASSERT(OneGrantPerBank_A, $onehot0(bank_grant[b]))
    `KSC_ASSERT_IF(ReturnToHeldUnit_A, read2_q[b].valid, read_hit_o[b])
  end

  `KSC_COVER(TwoOperandsOneRead_C, granted_o[0].valid && $countones(granted_o[0].operands) > 1)

endmodule
