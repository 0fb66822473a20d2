// Test-plan cover points of the packed FP16 and FDOT2 data

module ksc_cover_packed
  import ksc_pkg::*;
  import ksc_isa_pkg::*;
(
  input logic      clk_i,
  input logic      rst_ni,
  input pipe_req_t req_i,
  input pipe_rsp_t rsp_i
);

  localparam int unsigned Depth = 32;
  localparam int unsigned MaxAge = 64;
  localparam logic [14:0] HalfInf = 15'h7C00;
  localparam logic [14:0] HalfMax = 15'h7BFF;
  localparam logic [30:0] SingleInf = 31'h7F80_0000;
  localparam logic [30:0] HalfMaxAsSingle = 31'h477F_E000;
  localparam logic [30:0] HalfLimitAsSingle = 31'h4780_0000;
  localparam int unsigned ProductW = 80;

  typedef logic [15:0] half_t;

  // Element classes
  function automatic logic is_sub16(half_t h);
    return h[14:10] == '0 && h[9:0] != '0;
  endfunction

  function automatic logic is_zero16(half_t h);
    return h[14:0] == '0;
  endfunction

  function automatic logic is_special16(half_t h);
    return h[14:10] == '1;
  endfunction

  function automatic logic is_sub32(logic [31:0] x);
    return x[30:23] == '0 && x[22:0] != '0;
  endfunction

  function automatic logic is_special32(logic [31:0] x);
    return x[30:23] == '1;
  endfunction

  // Magnitude of a finite binary16 product in units of 2^-48
  function automatic logic [ProductW-1:0] product(half_t a, half_t b);
    logic [10:0] ma = {a[14:10] != '0, a[9:0]};
    logic [10:0] mb = {b[14:10] != '0, b[9:0]};
    int shift = (a[14:10] == '0 ? 1 : int'(a[14:10])) + (b[14:10] == '0 ? 1 : int'(b[14:10])) - 2;
    return (ProductW'(ma) * ProductW'(mb)) << shift;
  endfunction

  // Per-lane facts of a request
  function automatic logic any_sub_ab(pipe_req_t req, logic with_c);
    logic hit = 1'b0;
    for (int l = 0; l < HalfLanes; l++) begin
      for (int e = 0; e < 2; e++) begin
        hit |= req.mask[l] && (is_sub16(req.a[l][16*e+:16]) || is_sub16(req.b[l][16*e+:16]) ||
                               (with_c && is_sub16(req.c[l][16*e+:16])));
      end
    end
    return hit;
  endfunction

  function automatic logic any_sub_h2f(pipe_req_t req);
    logic hit = 1'b0;
    for (int l = 0; l < HalfLanes; l++) hit |= req.mask[l] && is_sub16(req.a[l][16*req.func[0]+:16]);
    return hit;
  endfunction

  // A binary32 value below the binary16 normal range, or above its largest finite value
  function automatic logic any_f2h_below(pipe_req_t req);
    logic hit = 1'b0;
    for (int l = 0; l < HalfLanes; l++) begin
      hit |= req.mask[l] && req.a[l][30:0] != '0 && req.a[l][30:23] < 8'd113;
      hit |= req.mask[l] && req.b[l][30:0] != '0 && req.b[l][30:23] < 8'd113;
    end
    return hit;
  endfunction

  function automatic logic any_f2h_above(pipe_req_t req);
    logic hit = 1'b0;
    for (int l = 0; l < HalfLanes; l++) begin
      hit |= req.mask[l] && !is_special32(req.a[l]) && req.a[l][30:0] > HalfMaxAsSingle;
      hit |= req.mask[l] && !is_special32(req.b[l]) && req.b[l][30:0] > HalfMaxAsSingle;
    end
    return hit;
  endfunction

  // FDOT2 operands of one lane without NaN or infinity
  function automatic logic dot_finite(logic [31:0] a, logic [31:0] b, logic [31:0] c);
    return !is_special16(a[15:0]) && !is_special16(a[31:16]) && !is_special16(b[15:0]) &&
           !is_special16(b[31:16]) && !is_special32(c);
  endfunction

  // The two products cancel exactly, both nonzero
  function automatic logic dot_cancel(logic [31:0] a, logic [31:0] b, logic [31:0] c);
    logic sign0 = a[15] ^ b[15];
    logic sign1 = a[31] ^ b[31];
    logic nonzero = !is_zero16(a[15:0]) && !is_zero16(b[15:0]) && !is_zero16(a[31:16]) &&
                    !is_zero16(b[31:16]);
    return dot_finite(a, b, c) && nonzero && sign0 != sign1 &&
           product(a[15:0], b[15:0]) == product(a[31:16], b[31:16]);
  endfunction

  // The products sum to zero, cancelling or as zeros, and c is a nonzero finite value
  function automatic logic dot_pass(logic [31:0] a, logic [31:0] b, logic [31:0] c);
    logic zero0 = is_zero16(a[15:0]) || is_zero16(b[15:0]);
    logic zero1 = is_zero16(a[31:16]) || is_zero16(b[31:16]);
    return dot_finite(a, b, c) && c[30:0] != '0 && ((zero0 && zero1) || dot_cancel(a, b, c));
  endfunction

  function automatic logic any_dot(pipe_req_t req, int kind);
    logic hit = 1'b0;
    for (int l = 0; l < HalfLanes; l++) begin
      case (kind)
        0: hit |= req.mask[l] && dot_cancel(req.a[l], req.b[l], req.c[l]);
        1: hit |= req.mask[l] && dot_pass(req.a[l], req.b[l], req.c[l]);
        2: hit |= req.mask[l] && dot_pass(req.a[l], req.b[l], req.c[l]) && is_sub32(req.c[l]);
        3: hit |= req.mask[l] && is_sub32(req.c[l]);
        default: hit |= req.mask[l] && (is_sub16(req.a[l][15:0]) || is_sub16(req.a[l][31:16]) ||
                                        is_sub16(req.b[l][15:0]) || is_sub16(req.b[l][31:16]));
      endcase
    end
    return hit;
  endfunction

  // Requests on their way through the pipe, matched to responses by slot, sequence and half
  typedef struct packed {
    logic            valid;
    slot_t           slot;
    logic [SeqW-1:0] seq;
    logic            half;
    opcode_e         opcode;
    logic [RmW-1:0]  rm;
    half_data_t      a;
    half_data_t      b;
    half_data_t      c;
    logic [7:0]      age;
  } pending_t;

  pending_t                   pending_q[Depth];
  logic [$clog2(Depth)-1:0]   next_q;
  logic                       matched;
  pending_t                   match;

  always_comb begin
    matched = 1'b0;
    match   = '0;
    for (int i = 0; i < Depth; i++) begin
      if (!matched && rsp_i.valid && pending_q[i].valid && pending_q[i].slot == rsp_i.meta.slot &&
          pending_q[i].seq == rsp_i.meta.seq && pending_q[i].half == rsp_i.half) begin
        matched = 1'b1;
        match   = pending_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
      for (int i = 0; i < Depth; i++) pending_q[i] <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if (pending_q[i].valid) pending_q[i].age <= pending_q[i].age + 8'd1;
        if (pending_q[i].age > 8'(MaxAge)) pending_q[i].valid <= 1'b0;
        if (matched && pending_q[i].valid && pending_q[i].slot == match.slot &&
            pending_q[i].seq == match.seq && pending_q[i].half == match.half)
          pending_q[i].valid <= 1'b0;
      end
      if (req_i.valid && req_i.opcode inside {[OP_HADD2 : OP_FDOT2]}) begin
        pending_q[next_q] <= '{
            valid: 1'b1,
            slot: req_i.meta.slot,
            seq: req_i.meta.seq,
            half: req_i.half,
            opcode: req_i.opcode,
            rm: req_i.rm,
            a: req_i.a,
            b: req_i.b,
            c: req_i.c,
            age: '0
        };
        next_q <= next_q + 1'b1;
      end
    end
  end

  // Result classes of a matched response, per element, with the operands it came from
  function automatic logic any_result(pending_t p, pipe_rsp_t rsp, int kind);
    logic hit = 1'b0;
    for (int l = 0; l < HalfLanes; l++) begin
      for (int e = 0; e < 2; e++) begin
        half_t r = rsp.result[l][16*e+:16];
        logic  finite_in = !is_special16(p.a[l][16*e+:16]) && !is_special16(p.b[l][16*e+:16]) &&
                          (p.opcode != OP_HFMA2 || !is_special16(p.c[l][16*e+:16]));
        logic  nonzero_in = !is_zero16(p.a[l][16*e+:16]) && !is_zero16(p.b[l][16*e+:16]) &&
                           (p.opcode != OP_HFMA2 || !is_zero16(p.c[l][16*e+:16]));
        logic  beyond = 1'b0;

        // The exact result is at or above 2^16, the first power of two past the largest finite
        if (p.opcode == OP_F2H2) begin
          finite_in  = !is_special32(e == 0 ? p.a[l] : p.b[l]);
          nonzero_in = 1'b1;
          beyond     = (e == 0 ? p.a[l][30:0] : p.b[l][30:0]) >= HalfLimitAsSingle;
        end else if (p.opcode == OP_HMUL2) begin
          beyond = product(p.a[l][16*e+:16], p.b[l][16*e+:16]) >= (ProductW'(1) << 64);
        end
        case (kind)
          0: hit |= rsp.mask[l] && is_sub16(r);
          1: hit |= rsp.mask[l] && finite_in && r[14:0] == HalfInf;
          2: hit |= rsp.mask[l] && finite_in && beyond && r[14:0] == HalfMax;
          default: hit |= rsp.mask[l] && finite_in && nonzero_in && is_zero16(r);
        endcase
      end
    end
    return hit;
  endfunction

  function automatic logic any_dot_result(pending_t p, pipe_rsp_t rsp, int kind);
    logic hit = 1'b0;
    for (int l = 0; l < HalfLanes; l++) begin
      logic finite_in = dot_finite(p.a[l], p.b[l], p.c[l]);
      case (kind)
        0: hit |= rsp.mask[l] && is_sub32(rsp.result[l]);
        default: hit |= rsp.mask[l] && finite_in && rsp.result[l][30:0] == SingleInf;
      endcase
    end
    return hit;
  endfunction

  logic req_live;
  logic rsp_live;

  assign req_live = req_i.valid && req_i.mask != '0;
  assign rsp_live = matched && rsp_i.mask != '0;

  // Subnormal operands
  hadd2_subnormal_input: cover property (@(posedge clk_i) disable iff (!rst_ni)
    req_live && req_i.opcode == OP_HADD2 && any_sub_ab(req_i, 1'b0));
  hmul2_subnormal_input: cover property (@(posedge clk_i) disable iff (!rst_ni)
    req_live && req_i.opcode == OP_HMUL2 && any_sub_ab(req_i, 1'b0));
  hfma2_subnormal_input: cover property (@(posedge clk_i) disable iff (!rst_ni)
    req_live && req_i.opcode == OP_HFMA2 && any_sub_ab(req_i, 1'b1));
  hmin2_subnormal_input: cover property (@(posedge clk_i) disable iff (!rst_ni)
    req_live && req_i.opcode == OP_HMIN2 && any_sub_ab(req_i, 1'b0));
  hmax2_subnormal_input: cover property (@(posedge clk_i) disable iff (!rst_ni)
    req_live && req_i.opcode == OP_HMAX2 && any_sub_ab(req_i, 1'b0));
  h2f_subnormal_input: cover property (@(posedge clk_i) disable iff (!rst_ni)
    req_live && req_i.opcode == OP_H2F && any_sub_h2f(req_i));
  f2h2_below_half_normal_input: cover property (@(posedge clk_i) disable iff (!rst_ni)
    req_live && req_i.opcode == OP_F2H2 && any_f2h_below(req_i));
  f2h2_above_half_largest_input: cover property (@(posedge clk_i) disable iff (!rst_ni)
    req_live && req_i.opcode == OP_F2H2 && any_f2h_above(req_i));
  fdot2_subnormal_half_input: cover property (@(posedge clk_i) disable iff (!rst_ni)
    req_live && req_i.opcode == OP_FDOT2 && any_dot(req_i, 4));
  fdot2_subnormal_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    req_live && req_i.opcode == OP_FDOT2 && any_dot(req_i, 3));

  // FDOT2 cancellation and the zero-sum pass-through of c
  fdot2_products_cancel: cover property (@(posedge clk_i) disable iff (!rst_ni)
    req_live && req_i.opcode == OP_FDOT2 && any_dot(req_i, 0));
  fdot2_zero_sum_passes_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    req_live && req_i.opcode == OP_FDOT2 && any_dot(req_i, 1));
  fdot2_zero_sum_passes_subnormal_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
    req_live && req_i.opcode == OP_FDOT2 && any_dot(req_i, 2));

  // Results: subnormal elements, overflow of finite operands, exact cancellation to zero
  hadd2_subnormal_result: cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_live && match.opcode == OP_HADD2 && any_result(match, rsp_i, 0));
  hmul2_subnormal_result: cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_live && match.opcode == OP_HMUL2 && any_result(match, rsp_i, 0));
  hfma2_subnormal_result: cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_live && match.opcode == OP_HFMA2 && any_result(match, rsp_i, 0));
  f2h2_subnormal_result: cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_live && match.opcode == OP_F2H2 && any_result(match, rsp_i, 0));
  hadd2_overflow_to_infinity: cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_live && match.opcode == OP_HADD2 && any_result(match, rsp_i, 1));
  hmul2_overflow_to_infinity: cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_live && match.opcode == OP_HMUL2 && any_result(match, rsp_i, 1));
  hfma2_overflow_to_infinity: cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_live && match.opcode == OP_HFMA2 && any_result(match, rsp_i, 1));
  f2h2_overflow_to_infinity: cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_live && match.opcode == OP_F2H2 && any_result(match, rsp_i, 1));
  hmul2_overflow_to_largest: cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_live && match.opcode == OP_HMUL2 && match.rm inside {RM_RTZ, RM_RDN, RM_RUP} &&
    any_result(match, rsp_i, 2));
  f2h2_overflow_to_largest: cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_live && match.opcode == OP_F2H2 && match.rm inside {RM_RTZ, RM_RDN, RM_RUP} &&
    any_result(match, rsp_i, 2));
  hadd2_cancels_to_zero: cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_live && match.opcode == OP_HADD2 && any_result(match, rsp_i, 3));
  hfma2_nonzero_terms_give_zero: cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_live && match.opcode == OP_HFMA2 && any_result(match, rsp_i, 3));
  fdot2_subnormal_result: cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_live && match.opcode == OP_FDOT2 && any_dot_result(match, rsp_i, 0));
  fdot2_overflow_to_infinity: cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_live && match.opcode == OP_FDOT2 && any_dot_result(match, rsp_i, 1));

endmodule
