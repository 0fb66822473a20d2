// Test-plan cover points of the CTA barrier

module ksc_cover_barrier
  import ksc_pkg::*;
#(
  parameter int unsigned EntryW = PartW + CtaW,
  parameter int unsigned NumEntries = NumParts * NumCtas
) (
  input logic                                       clk_i,
  input logic                                       rst_ni,
  input logic [NumSlots-1:0]                        release_i,
  input logic [NumSlots-1:0]                        slot_live_i,
  input logic [NumSlots-1:0]                        slot_finished_i,
  input logic [NumSlots-1:0][EntryW-1:0]            slot_key_i,
  input logic [NumEntries-1:0][CtaWarpsW-1:0]       freed_i
);

  // Look at the CTA of each released warp
  logic mates_running;
  logic mate_finished;

  always_comb begin
    mates_running = 1'b0;
    mate_finished = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      if (release_i[s]) begin
        if (freed_i[slot_key_i[s]] != '0) begin
          mate_finished = 1'b1;
        end
        for (int m = 0; m < NumSlots; m++) begin
          if (m != s && slot_live_i[m] && slot_key_i[m] == slot_key_i[s]) begin
            if (slot_finished_i[m]) begin
              mate_finished = 1'b1;
            end else begin
              mates_running = 1'b1;
            end
          end
        end
      end
    end
  end

  bar_passed_with_cta_running: cover property (@(posedge clk_i) disable iff (!rst_ni)
    mates_running);
  bar_passed_with_cta_warp_finished: cover property (@(posedge clk_i) disable iff (!rst_ni)
    mate_finished);

endmodule
