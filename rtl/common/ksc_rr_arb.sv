// Round-robin arbiter

module ksc_rr_arb #(
  parameter int unsigned N = 4,
  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  logic [N-1:0]    req_i,
  input  logic            advance_i,
  output logic [N-1:0]    gnt_o,
  output logic [IdxW-1:0] gnt_idx_o,
  output logic            gnt_valid_o
);

  `include "ksc_assert.svh"

  logic [N-1:0] mask_q, mask_d;
  logic [N-1:0] masked_req;
  logic [2*N-1:0] double_req;

  assign masked_req = req_i & mask_q;

  // Pick the first request at or after the pointer
  always_comb begin
    gnt_o = '0;
    gnt_idx_o = '0;
    gnt_valid_o = 1'b0;
    double_req = {req_i, masked_req};
    for (int i = 2 * N - 1; i >= 0; i--) begin
      if (double_req[i]) begin
        gnt_idx_o = IdxW'(i % N);
      end
    end
    if (|req_i) begin
      gnt_valid_o = 1'b1;
      gnt_o[gnt_idx_o] = 1'b1;
    end
  end

  // Move the pointer past the granted requester
  always_comb begin
    mask_d = mask_q;
    if (advance_i && gnt_valid_o) begin
      for (int i = 0; i < N; i++) begin
        mask_d[i] = (i > int'(gnt_idx_o));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else begin
      mask_q <= mask_d;
    end
  end

  `KSC_ASSERT(OneHotGrant, $onehot0(gnt_o))
  `KSC_ASSERT(GrantIsRequested, (gnt_o & ~req_i) == '0)

endmodule
