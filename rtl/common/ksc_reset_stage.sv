// Reset release stage

module ksc_reset_stage (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  logic release_q;

  // Assert at once, release one edge after the synchronized reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= 1'b0;
    end else begin
      release_q <= 1'b1;
    end
  end

  assign rst_no = release_q;

endmodule
