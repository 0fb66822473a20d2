// Memory tag ownership and quota properties

module ksc_mem_tags_props
  import ksc_pkg::*;
#(
    parameter int unsigned InfoW    = 20,
    parameter int unsigned Tags     = NumMemTags,
    parameter int unsigned SubCores = 1
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input part_cfg_t [NumParts-1:0]                part_cfg_i,
    input logic                                    take_valid_i,
    input logic      [ MemTagW-1:0]                take_tag_i,
    input part_t                                   take_part_i,
    input subcore_t                                take_subcore_i,
    input logic                                    req_valid_i,
    input logic                                    req_ready_i,
    input logic      [ MemTagW-1:0]                req_tag_i,
    input logic                                    rsp_valid_i,
    input logic                                    rsp_ready_i,
    input logic      [ MemTagW-1:0]                rsp_tag_i,
    input logic      [SubCores-1:0]                buf_wr_valid_i,
    input logic      [ MemTagW-1:0]                buf_wr_tag_i,
    input logic      [SubCores-1:0]                release_valid_i,
    input logic      [SubCores-1:0][  MemTagW-1:0] release_tag_i,
    input logic      [SubCores-1:0]                rsp_done_valid_i,
    input logic      [    Tags-1:0]                tag_free_i,
    input logic      [NumParts-1:0][TagCountW-1:0] held_i,
    // Internal state, for the invariants that make the proof inductive
    input logic                                    idle_seen_i,
    input logic      [    Tags-1:0][          1:0] table_state_i,
    input logic      [    Tags-1:0][    InfoW-1:0] table_info_i,
    input subcore_t  [    Tags-1:0]                table_sub_i,
    input logic                                    r_valid_i,
    input logic      [ MemTagW-1:0]                r_tag_i,
    input logic                                    r_owned_i,
    input subcore_t                                r_sub_i,
    input logic      [   InfoW-1:0]                r_info_i,
    input logic      [         1:0]                b_valid_i,
    input part_t     [         1:0]                b_ctx_i,
    input logic      [NumParts-1:0][TagCountW-1:0] quota_i,
    input logic      [SubCores-1:0]                pick_i,
    input logic      [SubCores-1:0][  MemTagW-1:0] pick_tag_i,
    input logic      [SubCores-1:0][     Tags-1:0] pick_hot_i,
    input logic      [SubCores-1:0][     Tags-1:0] buffered_i
);

  // Tag life as the memory pipe guide states it
  typedef enum logic [2:0] {
    SH_FREE,
    SH_PRESENTED,
    SH_OUTSTANDING,
    SH_RETURNED,
    SH_BUFFERED
  } shadow_e;

  localparam logic [1:0] TableFree = 2'd0;
  localparam logic [1:0] TablePresented = 2'd1;
  localparam logic [1:0] TableOutstanding = 2'd2;
  localparam logic [1:0] TableBuffered = 2'd3;

  // Note the first cycle out of reset, in which the quota copy is loaded
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  shadow_e  [Tags-1:0] shadow_q;
  part_t    [Tags-1:0] owner_q;
  subcore_t [Tags-1:0] sub_q;
  logic accept, answer;
  logic buf_wr_any;

  assign buf_wr_any = |buf_wr_valid_i;

  assign accept = req_valid_i && req_ready_i;
  assign answer = rsp_valid_i && rsp_ready_i && (32'(rsp_tag_i) < Tags) &&
                  (shadow_q[rsp_tag_i] == SH_OUTSTANDING);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '{default: SH_FREE};
      owner_q  <= '0;
      sub_q    <= '0;
    end else begin
      for (int t = 0; t < Tags; t++) begin
        if (shadow_q[t] == SH_RETURNED) begin
          shadow_q[t] <= (buf_wr_any && (buf_wr_tag_i == MemTagW'(t))) ? SH_BUFFERED : SH_FREE;
        end
        for (int s = 0; s < SubCores; s++) begin
          if ((shadow_q[t] == SH_BUFFERED) && release_valid_i[s] &&
              (release_tag_i[s] == MemTagW'(t))) begin
            shadow_q[t] <= SH_FREE;
          end
        end
      end
      if (take_valid_i) begin
        shadow_q[take_tag_i] <= SH_PRESENTED;
        owner_q[take_tag_i]  <= take_part_i;
        sub_q[take_tag_i]    <= take_subcore_i;
      end
      if (accept) begin
        shadow_q[req_tag_i] <= SH_OUTSTANDING;
      end
      if (answer) begin
        shadow_q[rsp_tag_i] <= SH_RETURNED;
      end
    end
  end

  // Count held tags per partition as the table should: up at a take, and down when the shadow tag
  // is free again, two cycles after the answering response or at the release of buffered load data.
  // Keep the same count for the tags up to each tag number too. A solver cannot count the held
  // tags of one sum in an induction step, but each prefix count differs from the one before by
  // one tag, so the step needs no more than one tag at a time.
  logic answer_q;
  part_t answer_part_q;
  logic [MemTagW-1:0] answer_tag_q;
  logic [NumParts-1:0][TagCountW-1:0] ghost_q;
  logic [Tags-1:0][NumParts-1:0][TagCountW-1:0] prefix_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_q <= 1'b0;
      answer_part_q <= '0;
      answer_tag_q <= '0;
      ghost_q <= '0;
      prefix_q <= '0;
    end else begin
      answer_q <= answer;
      answer_part_q <= owner_q[rsp_tag_i];
      answer_tag_q <= rsp_tag_i;
      for (int p = 0; p < NumParts; p++) begin
        logic take_here;
        logic free_here;
        logic [TagCountW-1:0] release_here;
        logic [Tags-1:0][TagCountW-1:0] release_below;
        take_here = take_valid_i && (take_part_i == part_t'(p));
        free_here = answer_q && (answer_part_q == part_t'(p)) &&
                    !(buf_wr_any && (buf_wr_tag_i == answer_tag_q));
        release_here = '0;
        release_below = '0;
        for (int s = 0; s < SubCores; s++) begin
          logic released;
          released = release_valid_i[s] && (owner_q[release_tag_i[s]] == part_t'(p));
          release_here += TagCountW'(released);
          for (int k = 0; k < Tags; k++) begin
            release_below[k] += TagCountW'(released && (32'(release_tag_i[s]) <= k));
          end
        end
        ghost_q[p] <= ghost_q[p] + TagCountW'(take_here) - TagCountW'(free_here) - release_here;
        for (int k = 0; k < Tags; k++) begin
          prefix_q[k][p] <= prefix_q[k][p] +
                            TagCountW'(take_here && (32'(take_tag_i) <= k)) -
                            TagCountW'(free_here && (32'(answer_tag_q) <= k)) -
                            release_below[k];
        end
      end
    end
  end

  // Keep each tag's sub-core of the cycle before, to check that it holds while the tag is held
  logic [Tags-1:0] held_q;
  subcore_t [Tags-1:0] table_sub_q;
  logic [Tags-1:0] sub_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      table_sub_q <= '0;
    end else begin
      for (int t = 0; t < Tags; t++) begin
        held_q[t] <= (shadow_q[t] != SH_FREE);
      end
      table_sub_q <= table_sub_i;
    end
  end

  always_comb begin
    for (int t = 0; t < Tags; t++) begin
      sub_kept[t] = !(held_q[t] && (shadow_q[t] != SH_FREE)) || (table_sub_i[t] == table_sub_q[t]);
    end
  end

  // Count the tags each partition holds
  logic [NumParts-1:0][TagCountW-1:0] shadow_held;
  logic [NumParts-1:0][  TagCountW:0] claimed;
  logic [NumParts-1:0] quota_kept, held_match, claim_kept, copy_kept, ghost_match, tally_match;
  logic [Tags-1:0] returned_match;
  logic answer_returned;
  logic hot_follows;
  logic [SubCores-1:0][Tags-1:0] buffered_follows;
  logic [SubCores-1:0] buffered_to_own, released_by_own, done_to_own;
  logic [Tags-1:0][NumParts-1:0] prefix_match;
  logic [Tags-1:0] free_match, table_match, shadow_legal;
  logic [MemTagW:0] presented;
  logic r_match;
  logic answer_match;
  logic all_free;

  always_comb begin
    shadow_held = '0;
    presented = '0;
    all_free = 1'b1;
    for (int t = 0; t < Tags; t++) begin
      for (int p = 0; p < NumParts; p++) begin
        shadow_held[p] += TagCountW'((shadow_q[t] != SH_FREE) && (owner_q[t] == part_t'(p)));
      end
      presented = presented + (MemTagW + 1)'(shadow_q[t] == SH_PRESENTED);
      all_free &= (shadow_q[t] == SH_FREE);
      free_match[t]   = tag_free_i[t] == (shadow_q[t] == SH_FREE);
      shadow_legal[t] = (shadow_q[t] <= SH_BUFFERED);
      case (shadow_q[t])
        SH_FREE:      table_match[t] = (table_state_i[t] == TableFree);
        SH_PRESENTED: table_match[t] = (table_state_i[t] == TablePresented);
        SH_BUFFERED:  table_match[t] = (table_state_i[t] == TableBuffered);
        default:      table_match[t] = (table_state_i[t] == TableOutstanding);
      endcase
      if ((shadow_q[t] != SH_FREE) && ((table_info_i[t][InfoW-1-:PartW] != owner_q[t]) ||
                                       (table_sub_i[t] != sub_q[t]))) begin
        table_match[t] = 1'b0;
      end
    end
    for (int p = 0; p < NumParts; p++) begin
      claimed[p] = {1'b0, held_i[p]};
      for (int i = 0; i < 2; i++) begin
        claimed[p] += (TagCountW + 1)'(b_valid_i[i] && (b_ctx_i[i] == part_t'(p)));
      end
      quota_kept[p]  = held_i[p] <= part_cfg_i[p].tag_quota;
      held_match[p]  = held_i[p] == shadow_held[p];
      ghost_match[p] = held_i[p] == ghost_q[p];
      tally_match[p] = (ghost_q[p] == shadow_held[p]) && (prefix_q[Tags-1][p] == ghost_q[p]);
      for (int k = 0; k < Tags; k++) begin
        prefix_match[k][p] = (prefix_q[k][p] == ((k == 0) ? '0 : prefix_q[(k == 0) ? 0 : k-1][p]) +
                              TagCountW'((shadow_q[k] != SH_FREE) && (owner_q[k] == part_t'(p))));
      end
      claim_kept[p] = (claimed[p] <= {1'b0, quota_i[p]});
      // The quota copy is zero in the first cycle out of reset, then follows the fixed setting
      copy_kept[p]  = run_q ? (quota_i[p] == part_cfg_i[p].tag_quota) : (quota_i[p] == '0);
    end
    for (int t = 0; t < Tags; t++) begin
      returned_match[t] = (shadow_q[t] != SH_RETURNED) ||
                          (answer_q && (answer_part_q == owner_q[t]) &&
                           (answer_tag_q == MemTagW'(t)));
    end
    answer_returned = !answer_q ||
                      ((32'(answer_tag_q) < Tags) && (shadow_q[answer_tag_q] == SH_RETURNED));
    // Each sender releases the tag it picked in the cycle before and keeps it as one bit per tag
    // too. Load data, releases and counted responses go to the sub-core that took the tag.
    hot_follows = 1'b1;
    for (int s = 0; s < SubCores; s++) begin
      hot_follows &= (release_valid_i[s] == pick_i[s]) &&
                     (!pick_i[s] || (release_tag_i[s] == pick_tag_i[s])) &&
                     (pick_hot_i[s] == (pick_i[s] ? (Tags'(1) << pick_tag_i[s]) : '0));
      buffered_to_own[s] = !buf_wr_valid_i[s] || (sub_q[buf_wr_tag_i] == subcore_t'(s));
      released_by_own[s] = !release_valid_i[s] || (sub_q[release_tag_i[s]] == subcore_t'(s));
      done_to_own[s] = !rsp_done_valid_i[s] ||
                       ((32'(r_tag_i) < Tags) && (sub_q[r_tag_i] == subcore_t'(s)));
      // Each sender's own buffered flags follow the tags buffered for its sub-core
      for (int t = 0; t < Tags; t++) begin
        buffered_follows[s][t] =
            (buffered_i[s][t] == ((shadow_q[t] == SH_BUFFERED) && (sub_q[t] == subcore_t'(s))));
      end
    end
    answer_match = (answer_q == (r_valid_i && r_owned_i)) &&
                   (!answer_q || ((answer_part_q == r_info_i[InfoW-1-:PartW]) &&
                                  (answer_tag_q == r_tag_i)));
    r_match = 1'b1;
    for (int t = 0; t < Tags; t++) begin
      if ((shadow_q[t] == SH_RETURNED) != (r_valid_i && r_owned_i && (r_tag_i == MemTagW'(t)))) begin
        r_match = 1'b0;
      end
    end
    if (r_valid_i && r_owned_i && ((32'(r_tag_i) >= Tags) ||
        (r_info_i[InfoW-1-:PartW] != owner_q[r_tag_i]) || (r_sub_i != sub_q[r_tag_i]) ||
        (table_state_i[r_tag_i] != TableOutstanding))) begin
      r_match = 1'b0;
    end
  end

`ifdef FORMAL
  // Check tag ownership and the invariants that make it inductive. Unless only the ownership is
  // asked for, check the tally, the held counts and the quota too.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!take_valid_i || (shadow_q[take_tag_i] == SH_FREE));
      assert (!accept || (shadow_q[req_tag_i] == SH_PRESENTED));
      assert (!buf_wr_any || (shadow_q[buf_wr_tag_i] == SH_RETURNED));
      for (int s = 0; s < SubCores; s++) begin
        assert (!release_valid_i[s] || (shadow_q[release_tag_i[s]] == SH_BUFFERED));
      end
      assert (&buffered_to_own);
      assert (&released_by_own);
      assert (&done_to_own);
      assert (&sub_kept);
      assert (&shadow_legal);
      assert (&free_match);
      assert (&table_match);
      assert (r_match);
      assert (presented == (MemTagW + 1)'(req_valid_i));
      assert (!req_valid_i || (32'(req_tag_i) < Tags));
      assert (!req_valid_i || (shadow_q[req_tag_i] == SH_PRESENTED));
      assert (idle_seen_i || all_free);
      assert (hot_follows);
      assert (&buffered_follows);
`ifndef KSC_FORMAL_OWNERSHIP
      assert (&returned_match);
      assert (answer_returned);
      assert (answer_match);
      assert (&prefix_match);
      assert (&tally_match);
      assert (&ghost_match);
      assert (&held_match);
      assert (&quota_kept);
      assert (&claim_kept);
      assert (&copy_kept);
`endif
    end
  end
`else
  NoTagTakenTwice :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_valid_i |-> shadow_q[take_tag_i] == SH_FREE);
  AcceptedTagPresented :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> shadow_q[req_tag_i] == SH_PRESENTED);
  BufferedOnlyAnswered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    buf_wr_any |-> shadow_q[buf_wr_tag_i] == SH_RETURNED);
  for (genvar s = 0; s < SubCores; s++) begin : g_sub
    ReleasedOnlyBuffered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_i[s] |-> shadow_q[release_tag_i[s]] == SH_BUFFERED);
  end
  BufferedToOwnSubCore :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &buffered_to_own);
  ReleasedByOwnSubCore :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &released_by_own);
  DoneToOwnSubCore :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &done_to_own);
  SubCoreKeptWhileHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &sub_kept);
  FreedOnceByResponse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &free_match);
  HeldCountsTags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &held_match);
  AnswerInResponseStage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer_match);
  HeldFollowsTakesAndFrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &ghost_match);
  TallyCountsTags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &tally_match);
  PrefixCountsTags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &prefix_match);
  QuotaNeverExceeded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &quota_kept);
  NoTagBeforeIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_seen_i || all_free);
  OnePresentedTag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) presented == (MemTagW + 1)'(req_valid_i));
  PresentedTagShadowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i |-> (32'(req_tag_i) < Tags) && (shadow_q[req_tag_i] == SH_PRESENTED));
  PickedTagOneHot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hot_follows);
  BufferedCopyFollowsShadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &buffered_follows);
  ShadowStateLegal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &shadow_legal);
  TableFollowsShadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &table_match);
  ResponseStageFollowsShadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_match);
  ReturnedOnlyAnswered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &returned_match);
  AnswerLeavesReturned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer_returned);
  ClaimWithinQuota :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &claim_kept);
  for (genvar p = 0; p < NumParts; p++) begin : g_quota_copy
    QuotaCopyLoaded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) run_q |-> quota_i[p] == $past(
        part_cfg_i[p].tag_quota
    ));
  end
`endif

endmodule
