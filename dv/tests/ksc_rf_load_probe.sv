// Bank read load of the register file

module ksc_rf_load_probe
  import ksc_pkg::*;
(
  input logic                       clk_i,
  input logic                       rst_ni,
  input rf_rd_req_t [NumBanks-1:0] rd_req_i,
  input logic       [NumBanks-1:0] rd_blocked_i
);

  logic [NumBanks-1:0] blocked_q;

  // Count collector reads, blocked cycles and the current run of cycles in which the read port was
  // taken, by the collector or because the flag of the cycle before blocked it
  always @(posedge clk_i) begin
    if (rst_ni) begin
      ksc_tb_pkg::ksc_bank_load::cycles++;
      for (int b = 0; b < NumBanks; b++) begin
        if (rd_req_i[b].valid === 1'b1) ksc_tb_pkg::ksc_bank_load::reads[b]++;
        if (rd_blocked_i[b] === 1'b1) ksc_tb_pkg::ksc_bank_load::blocked[b]++;
        if (rd_req_i[b].valid === 1'b1 || blocked_q[b] === 1'b1) ksc_tb_pkg::ksc_bank_load::busy_run[b]++;
        else ksc_tb_pkg::ksc_bank_load::busy_run[b] = 0;
      end
    end
    blocked_q <= rd_blocked_i;
  end

endmodule

bind ksc_regfile ksc_rf_load_probe u_load_probe (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .rd_req_i    (rd_req_i),
  .rd_blocked_i(rd_blocked_o)
);
