// Memory tag tally proof

module ksc_mem_tally_formal
  import ksc_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input part_cfg_t [  NumParts-1:0]                part_cfg_i,
    input logic                                      take_valid_i,
    input logic      [   MemTagW-1:0]                take_tag_i,
    input part_t                                     take_part_i,
    input logic                                      req_valid_i,
    input logic                                      req_ready_i,
    input logic      [   MemTagW-1:0]                req_tag_i,
    input logic                                      rsp_valid_i,
    input logic                                      rsp_ready_i,
    input logic      [   MemTagW-1:0]                rsp_tag_i,
    input logic                                      buf_wr_valid_i,
    input logic      [   MemTagW-1:0]                buf_wr_tag_i,
    input logic                                      release_valid_i,
    input logic      [   MemTagW-1:0]                release_tag_i,
    input logic      [NumMemTags-1:0]                tag_free_i,
    input logic      [  NumParts-1:0][TagCountW-1:0] held_i
);

  ksc_mem_tags_props u_props (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .part_cfg_i   (part_cfg_i),
      .take_valid_i (take_valid_i),
      .take_tag_i   (take_tag_i),
      .take_part_i  (take_part_i),
      .req_valid_i  (req_valid_i),
      .req_ready_i  (req_ready_i),
      .req_tag_i    (req_tag_i),
      .rsp_valid_i  (rsp_valid_i),
      .rsp_ready_i  (rsp_ready_i),
      .rsp_tag_i    (rsp_tag_i),
      .buf_wr_valid_i(buf_wr_valid_i),
      .buf_wr_tag_i (buf_wr_tag_i),
      .release_valid_i(release_valid_i),
      .release_tag_i(release_tag_i),
      .tag_free_i   (tag_free_i),
      .held_i       (held_i),
      .idle_seen_i  (1'b1),
      .table_state_i('0),
      .table_info_i ('0),
      .r_valid_i    (1'b0),
      .r_tag_i      ('0),
      .r_owned_i    (1'b0),
      .r_info_i     ('0),
      .b_valid_i    ('0),
      .b_ctx_i      ('0),
      .quota_i      ('0)
  );

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

endmodule
