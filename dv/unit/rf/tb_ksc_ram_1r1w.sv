// RAM wrapper testbench

module tb_ksc_ram_1r1w;

  localparam int unsigned Ops = 4000;

  logic clk;
  int   errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Check one configuration against a reference array. Read data is compared after the next
  // address has been applied, so a read mux that follows the live address is caught.
  `define KSC_RAM_CASE(NAME, W, D) \
    logic NAME``_rd_en, NAME``_wr_en; \
    logic [$clog2(D)-1:0] NAME``_rd_addr, NAME``_wr_addr; \
    logic [W-1:0] NAME``_rd_data, NAME``_wr_data, NAME``_wr_mask; \
    ksc_ram_1r1w #(.Width(W), .Depth(D)) u_``NAME ( \
      .clk_i     (clk), \
      .rd_en_i   (NAME``_rd_en), \
      .rd_addr_i (NAME``_rd_addr), \
      .rd_data_o (NAME``_rd_data), \
      .wr_en_i   (NAME``_wr_en), \
      .wr_addr_i (NAME``_wr_addr), \
      .wr_data_i (NAME``_wr_data), \
      .wr_mask_i (NAME``_wr_mask) \
    ); \
    task automatic run_``NAME(); \
      logic [W-1:0] model[D]; \
      logic [W-1:0] expect_q; \
      logic pending; \
      pending = 1'b0; \
      NAME``_rd_en = 1'b0; \
      NAME``_wr_en = 1'b0; \
      for (int a = 0; a < D; a++) begin \
        @(negedge clk); \
        NAME``_wr_en = 1'b1; \
        NAME``_wr_addr = a; \
        NAME``_wr_data = {((W + 31) / 32){$urandom()}}; \
        NAME``_wr_mask = '1; \
        model[a] = NAME``_wr_data; \
      end \
      for (int i = 0; i < Ops; i++) begin \
        @(negedge clk); \
        NAME``_rd_en = $urandom_range(0, 1); \
        NAME``_wr_en = $urandom_range(0, 1); \
        NAME``_rd_addr = $urandom_range(0, D - 1); \
        NAME``_wr_addr = (i % 5 == 0) ? NAME``_rd_addr : $urandom_range(0, D - 1); \
        NAME``_wr_data = {((W + 31) / 32){$urandom()}}; \
        NAME``_wr_mask = {((W + 31) / 32){$urandom()}}; \
        #1; \
        if (pending && NAME``_rd_data !== expect_q) begin \
          $error("%s: read %0d got %h expected %h", `"NAME`", i, NAME``_rd_data, expect_q); \
          errors++; \
        end \
        pending = NAME``_rd_en; \
        if (NAME``_rd_en) expect_q = model[NAME``_rd_addr]; \
        if (NAME``_wr_en) begin \
          model[NAME``_wr_addr] = (model[NAME``_wr_addr] & ~NAME``_wr_mask) | \
                                  (NAME``_wr_data & NAME``_wr_mask); \
        end \
      end \
      @(negedge clk); \
      NAME``_rd_en = 1'b0; \
      NAME``_wr_en = 1'b0; \
      $display("ram %s (%0d x %0d): %0d random operations done", `"NAME`", D, W, Ops); \
    endtask

  `KSC_RAM_CASE(macro_two_groups, 100, 256)
  `KSC_RAM_CASE(macro_bank, 1248, 128)
  `KSC_RAM_CASE(flops, 40, 64)

  initial begin
    errors = 0;
    run_macro_two_groups();
    run_macro_bank();
    run_flops();
    if (errors != 0) $fatal(1, "tb_ksc_ram_1r1w: %0d mismatches", errors);
    $display("tb_ksc_ram_1r1w: PASS");
    $finish;
  end

endmodule
