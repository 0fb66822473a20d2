// Reset release stage

module ksc_reset_stage (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic release_i,
  output logic rst_no
);

  // Keep every stage, because synthesis would otherwise merge the equal stages of several units
  // into one register and one reset net
  (* keep *) logic release_q;

  // Assert at once from the reset input, release one edge after the synchronized release. The
  // release input is still low when the reset input rises, so that edge cannot upset the stage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= 1'b0;
    end else begin
      release_q <= release_i;
    end
  end

  assign rst_no = release_q;

endmodule
