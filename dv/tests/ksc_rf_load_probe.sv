// Bank port probe of the register file

module ksc_rf_load_probe
  import ksc_pkg::*;
(
  input logic                       clk_i,
  input logic                       rst_ni,
  input rf_rd_req_t [NumBanks-1:0] rd_req_i,
  input rf_wr_t     [NumBanks-1:0] wr_i,
  input logic       [NumBanks-1:0] rd_blocked_i
);

  logic [NumBanks-1:0] blocked_q;
  logic [NumBanks-1:0] blocked_qq;
  int                  subcore = -1;

  // Register the probe of each sub-core's register file
  initial ksc_tb_pkg::ksc_bank_load::probes.push_back($sformatf("%m"));

  // Sample at the falling edge, so a test that reads the counts at a rising edge sees the cycle that
  // the edge ends. A read port blocked for one cycle alone is a scrub read, a longer run an injection.
  // Only the register file of the sub-core in focus is noted.
  always @(negedge clk_i) begin
    if (subcore < 0) subcore = ksc_tb_pkg::ksc_bank_load::subcore_of($sformatf("%m"));
    if (rst_ni === 1'b1 && subcore == ksc_tb_pkg::ksc_bank_load::focus) begin
      ksc_tb_pkg::ksc_bank_load::cycles++;
      for (int b = 0; b < NumBanks; b++) begin
        if (rd_req_i[b].valid === 1'b1) ksc_tb_pkg::ksc_bank_load::reads[b]++;
        if (rd_blocked_i[b] === 1'b1) ksc_tb_pkg::ksc_bank_load::blocked[b]++;
        if (rd_req_i[b].valid === 1'b1 || blocked_q[b] === 1'b1)
          ksc_tb_pkg::ksc_bank_load::busy_run[b]++;
        else ksc_tb_pkg::ksc_bank_load::busy_run[b] = 0;
        if (blocked_qq[b] !== 1'b1 && blocked_q[b] === 1'b1 && rd_blocked_i[b] !== 1'b1)
          ksc_tb_pkg::ksc_bank_load::note_scrub_read(b);
        if (wr_i[b].valid === 1'b1 && wr_i[b].mask === '1)
          ksc_tb_pkg::ksc_bank_load::row_written[b][wr_i[b].row] = ksc_tb_pkg::ksc_bank_load::cycles;
      end
    end
    blocked_qq = blocked_q;
    blocked_q = rd_blocked_i;
  end

endmodule

bind ksc_regfile ksc_rf_load_probe u_load_probe (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .rd_req_i    (rd_req_i),
  .wr_i        (wr_i),
  .rd_blocked_i(rd_blocked_o)
);
