// Two-port RAM wrapper

module ksc_ram_1r1w #(
  parameter  int unsigned Width = 32,
  parameter  int unsigned Depth = 128,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic             clk_i,
  input  logic             rd_en_i,
  input  logic [AddrW-1:0] rd_addr_i,
  output logic [Width-1:0] rd_data_o,
  input  logic             wr_en_i,
  input  logic [AddrW-1:0] wr_addr_i,
  input  logic [Width-1:0] wr_data_i,
  input  logic [Width-1:0] wr_mask_i
);

  `include "ksc_assert.svh"

  localparam int unsigned FlopBitsMax = 4096;
  localparam int unsigned MacroWords = 128;
  localparam int unsigned MacroBits = 64;
  localparam int unsigned MacroAddrW = 7;
  localparam bit UseMacros = (Width * Depth > FlopBitsMax) && (Depth % MacroWords == 0);

  if (UseMacros) begin : g_macro
    localparam int unsigned Cols = (Width + MacroBits - 1) / MacroBits;
    localparam int unsigned Groups = Depth / MacroWords;
    localparam int unsigned PadW = Cols * MacroBits;
    localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;

    logic [PadW-1:0] wr_data_pad;
    logic [PadW-1:0] wr_mask_pad;
    logic [Groups-1:0][PadW-1:0] rd_data_group;
    logic [GroupW-1:0] rd_group;
    logic [GroupW-1:0] wr_group;
    logic [Width-1:0] rd_data_sel;

    // Pad the last column with masked-off bits
    assign wr_data_pad = PadW'(wr_data_i);
    assign wr_mask_pad = PadW'(wr_mask_i);

    // Split the address into macro group and word
    if (Groups > 1) begin : g_groups
      logic [GroupW-1:0] rd_group_q;

      assign rd_group = rd_addr_i[AddrW-1:MacroAddrW];
      assign wr_group = wr_addr_i[AddrW-1:MacroAddrW];

      // Remember which group was read
      always_ff @(posedge clk_i) begin
        if (rd_en_i) begin
          rd_group_q <= rd_group;
        end
      end

      // Select the group that was read
      always_comb begin
        rd_data_sel = '0;
        for (int g = 0; g < Groups; g++) begin
          if (rd_group_q == GroupW'(g)) begin
            rd_data_sel = rd_data_group[g][Width-1:0];
          end
        end
      end
    end else begin : g_one_group
      assign rd_group = '0;
      assign wr_group = '0;
      assign rd_data_sel = rd_data_group[0][Width-1:0];
    end

    for (genvar g = 0; g < Groups; g++) begin : g_group
      for (genvar c = 0; c < Cols; c++) begin : g_col
        fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (rd_en_i && (rd_group == GroupW'(g))),
          .raddr_in (rd_addr_i[MacroAddrW-1:0]),
          .rdata_out(rd_data_group[g][c*MacroBits+:MacroBits]),
          .wclk     (clk_i),
          .wen_in   (wr_en_i && (wr_group == GroupW'(g))),
          .waddr_in (wr_addr_i[MacroAddrW-1:0]),
          .wdata_in (wr_data_pad[c*MacroBits+:MacroBits]),
          .wmask_in (wr_mask_pad[c*MacroBits+:MacroBits])
        );
      end
    end

    assign rd_data_o = rd_data_sel;

  end else begin : g_flop
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rd_data_q;

    // Read the old contents when a write hits the same word
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    // Write the masked bits
    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
      end
    end

    assign rd_data_o = rd_data_q;
  end

  `KSC_ASSERT_ALWAYS(ReadAddrInRange, rd_en_i |-> (32'(rd_addr_i) < Depth))
  `KSC_ASSERT_ALWAYS(WriteAddrInRange, wr_en_i |-> (32'(wr_addr_i) < Depth))

endmodule
