// INT32 pipe testbench

module tb_ksc_int_pipe;

  import ksc_pkg::*;
  import ksc_isa_pkg::*;

  localparam int unsigned NumReqs = 4000;
  localparam int unsigned NumDotReqs = 1500;
  localparam int unsigned Latency = 4;
  localparam int unsigned DirectedDots = 20;

  logic clk, rst_n;
  pipe_req_t req;
  pipe_rsp_t rsp;

  ksc_int_pipe u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (req),
      .rsp_o (rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Expected response with its due cycle
  typedef struct {
    int unsigned     due;
    logic            half;
    logic [SeqW-1:0] seq;
    half_mask_t      mask;
    half_data_t      result;
    half_mask_t      pred;
  } expect_t;

  expect_t expected[$];
  int unsigned cycle = 0;
  int unsigned errors;
  int unsigned checked;

  // Reference semantics of one lane, from the instruction set
  function automatic void model_lane(input opcode_e op, input logic [2:0] func, input logic neg_a,
                                     input logic neg_c, input logic [31:0] a, input logic [31:0] b,
                                     input logic [31:0] c, input logic pa, input logic pb,
                                     output logic [31:0] result, output logic pred);
    longint signed sa, sb;
    longint unsigned ua, ub, product;
    logic pin_a, pin_b;
    int signed byte_a, byte_b;
    result = '0;
    pred = 1'b0;
    sa = longint'($signed(a));
    sb = longint'($signed(b));
    ua = {32'd0, a};
    ub = {32'd0, b};
    case (op)
      OP_IADD: result = a + b;
      OP_ISUB: result = a - b;
      OP_IMUL: begin
        product = ua * ub;
        result  = product[31:0];
      end
      OP_IMULHI: begin
        if (func == 3'd0) begin
          product = longint'(sa * sb);
        end else begin
          product = ua * ub;
        end
        result = product[63:32];
      end
      OP_IMAD: begin
        product = ua * ub + {32'd0, c};
        result  = product[31:0];
      end
      OP_LOP: begin
        case (func)
          3'd0: result = a & b;
          3'd1: result = a | b;
          3'd2: result = a ^ b;
          default: result = a & ~b;
        endcase
      end
      OP_SHL:  result = a << b[4:0];
      OP_SHR:  result = (func == 3'd1) ? 32'(sa >>> b[4:0]) : a >> b[4:0];
      OP_IMIN: result = (func == 3'd1) ? ((ua < ub) ? a : b) : ((sa < sb) ? a : b);
      OP_IMAX: result = (func == 3'd1) ? ((ua > ub) ? a : b) : ((sa > sb) ? a : b);
      OP_SEL:  result = (pa ^ func[2]) ? a : b;
      OP_MOV:  result = b;
      OP_S2R:  result = b;
      OP_ISETP, OP_ISETPU: begin
        if (op == OP_ISETP) begin
          case (func)
            3'd0: pred = (sa == sb);
            3'd1: pred = (sa != sb);
            3'd2: pred = (sa < sb);
            3'd3: pred = (sa <= sb);
            3'd4: pred = (sa > sb);
            default: pred = (sa >= sb);
          endcase
        end else begin
          case (func)
            3'd0: pred = (ua == ub);
            3'd1: pred = (ua != ub);
            3'd2: pred = (ua < ub);
            3'd3: pred = (ua <= ub);
            3'd4: pred = (ua > ub);
            default: pred = (ua >= ub);
          endcase
        end
      end
      OP_PSETP: begin
        pin_a = pa ^ neg_a;
        pin_b = pb ^ neg_c;
        case (func)
          3'd0: pred = pin_a & pin_b;
          3'd1: pred = pin_a | pin_b;
          default: pred = pin_a ^ pin_b;
        endcase
      end
      OP_IDP4: begin
        result = c;
        for (int i = 0; i < 4; i++) begin
          byte_a = func[0] ? int'(a[8*i+:8]) : int'($signed(a[8*i+:8]));
          byte_b = func[1] ? int'(b[8*i+:8]) : int'($signed(b[8*i+:8]));
          result = result + 32'(byte_a * byte_b);
        end
      end
      default: result = '0;
    endcase
  endfunction

  // Pick a word of extreme and random bytes
  function automatic logic [31:0] pick_bytes();
    logic [31:0] word;
    for (int i = 0; i < 4; i++) begin
      case ($urandom_range(
          0, 7
      ))
        0: word[8*i+:8] = 8'h00;
        1: word[8*i+:8] = 8'h7F;
        2: word[8*i+:8] = 8'h80;
        3: word[8*i+:8] = 8'hFF;
        4: word[8*i+:8] = 8'($urandom_range(0, 2)) ^ {8{$urandom_range(0, 1) == 1}};
        5: word[8*i+:8] = 8'h81;
        default: word[8*i+:8] = 8'($urandom());
      endcase
    end
    return word;
  endfunction

  // Pick an accumulator, often near the wrap points
  function automatic logic [31:0] pick_addend();
    case ($urandom_range(
        0, 5
    ))
      0: return 32'h7FFF_FFFF - 32'($urandom_range(0, 70000));
      1: return 32'h8000_0000 + 32'($urandom_range(0, 70000));
      2: return 32'hFFFF_FFFF - 32'($urandom_range(0, 270000));
      3: return 32'($urandom_range(0, 270000));
      default: return pick_value();
    endcase
  endfunction

  // Pick an operand value with corner cases
  function automatic logic [31:0] pick_value();
    case ($urandom_range(
        0, 9
    ))
      0: return 32'h0000_0000;
      1: return 32'hFFFF_FFFF;
      2: return 32'h8000_0000;
      3: return 32'h7FFF_FFFF;
      4: return 32'($urandom_range(0, 40));
      5: return 32'h0000_FFFF;
      6: return 32'hFFFF_0000;
      default: return $urandom();
    endcase
  endfunction

  // Pick a legal integer opcode and function
  task automatic pick_op(output opcode_e op, output logic [2:0] func);
    opcode_e ops[18] = '{
        OP_NOP,
        OP_IADD,
        OP_ISUB,
        OP_IMUL,
        OP_IMULHI,
        OP_IMAD,
        OP_LOP,
        OP_SHL,
        OP_SHR,
        OP_IMIN,
        OP_IMAX,
        OP_SEL,
        OP_MOV,
        OP_ISETP,
        OP_ISETPU,
        OP_S2R,
        OP_PSETP,
        OP_IDP4
    };
    op = ops[$urandom_range(0, 17)];
    case (op)
      OP_IMULHI, OP_SHR, OP_IMIN, OP_IMAX: func = 3'($urandom_range(0, 1));
      OP_LOP, OP_IDP4: func = 3'($urandom_range(0, 3));
      OP_SHL: func = 3'd0;
      OP_ISETP, OP_ISETPU, OP_S2R: func = 3'($urandom_range(0, 5));
      OP_PSETP: func = 3'($urandom_range(0, 2));
      default: func = 3'($urandom_range(0, 7));
    endcase
  endtask

  // Drive one random half-warp and queue its expected result
  task automatic drive_random(input int unsigned index);
    expect_t item;
    opcode_e op;
    logic [2:0] func;
    pick_op(op, func);
    req = '0;
    req.valid = 1'b1;
    req.half = index[0];
    req.meta.seq = SeqW'(index);
    req.meta.part = part_t'($urandom_range(0, 3));
    req.opcode = op;
    req.func = func;
    req.rm = 3'($urandom());
    req.neg_a = 1'($urandom());
    req.neg_c = 1'($urandom());
    req.mask = ($urandom_range(0, 3) == 0) ? half_mask_t'($urandom()) : '1;
    req.pa = half_mask_t'($urandom());
    req.pb = half_mask_t'($urandom());
    for (int l = 0; l < HalfLanes; l++) begin
      req.a[l] = pick_value();
      req.b[l] = pick_value();
      req.c[l] = pick_value();
    end
    item.due  = cycle + Latency;
    item.half = req.half;
    item.seq  = req.meta.seq;
    item.mask = req.mask;
    for (int l = 0; l < HalfLanes; l++) begin
      logic [31:0] value;
      logic bit_pred;
      model_lane(op, func, req.neg_a, req.neg_c, req.a[l], req.b[l], req.c[l], req.pa[l], req.pb[l],
                 value, bit_pred);
      item.result[l] = req.mask[l] ? value : '0;
      item.pred[l]   = req.mask[l] & bit_pred;
    end
    expected.push_back(item);
  endtask

  // Drive one IDP4 half-warp of the given signedness and queue its expected result
  task automatic drive_dot(input int unsigned index, input logic [2:0] func,
                           input logic [31:0] a[HalfLanes], input logic [31:0] b[HalfLanes],
                           input logic [31:0] c[HalfLanes]);
    expect_t item;
    req = '0;
    req.valid = 1'b1;
    req.half = index[0];
    req.meta.seq = SeqW'(index);
    req.opcode = OP_IDP4;
    req.func = func;
    req.rm = 3'($urandom());
    req.neg_a = 1'($urandom());
    req.neg_c = 1'($urandom());
    req.mask = ($urandom_range(0, 7) == 0) ? half_mask_t'($urandom()) : '1;
    req.pa = half_mask_t'($urandom());
    req.pb = half_mask_t'($urandom());
    item.due = cycle + Latency;
    item.half = req.half;
    item.seq = req.meta.seq;
    item.mask = req.mask;
    for (int l = 0; l < HalfLanes; l++) begin
      logic [31:0] value;
      logic bit_pred;
      req.a[l] = a[l];
      req.b[l] = b[l];
      req.c[l] = c[l];
      model_lane(OP_IDP4, func, req.neg_a, req.neg_c, a[l], b[l], c[l], req.pa[l], req.pb[l], value,
                 bit_pred);
      item.result[l] = req.mask[l] ? value : '0;
      item.pred[l]   = 1'b0;
    end
    expected.push_back(item);
  endtask

  // Worked IDP4 results: func, a, b, c, result
  typedef struct packed {
    logic [2:0]  func;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
    logic [31:0] result;
  } dot_case_t;

  localparam dot_case_t DotCases[DirectedDots] = '{
      '{3'd0, 32'h8080_8080, 32'h8080_8080, 32'h0000_0000, 32'h0001_0000},
      '{3'd0, 32'h7F7F_7F7F, 32'h8080_8080, 32'h0000_0000, 32'hFFFF_0200},
      '{3'd0, 32'h7F7F_7F7F, 32'h7F7F_7F7F, 32'h0000_0000, 32'h0000_FC04},
      '{3'd0, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0000_0000, 32'h0000_0004},
      '{3'd0, 32'hFF00_0000, 32'h7F00_0000, 32'h0000_0000, 32'hFFFF_FF81},
      '{3'd0, 32'h0403_0201, 32'h0101_0101, 32'h0000_0005, 32'h0000_000F},
      '{3'd0, 32'h0000_0002, 32'h0300_0000, 32'h0000_0000, 32'h0000_0000},
      '{3'd0, 32'h0000_0001, 32'h0000_0001, 32'h7FFF_FFFF, 32'h8000_0000},
      '{3'd0, 32'h0000_00FF, 32'h0000_0001, 32'h8000_0000, 32'h7FFF_FFFF},
      '{3'd1, 32'hFFFF_FFFF, 32'h8080_8080, 32'h0000_0000, 32'hFFFE_0200},
      '{3'd1, 32'hFF00_0000, 32'h7F00_0000, 32'h0000_0000, 32'h0000_7E81},
      '{3'd1, 32'h0000_0080, 32'h0000_0080, 32'h0000_0000, 32'hFFFF_C000},
      '{3'd2, 32'h8080_8080, 32'hFFFF_FFFF, 32'h0000_0000, 32'hFFFE_0200},
      '{3'd2, 32'h0000_0080, 32'h0000_0080, 32'h0000_0000, 32'hFFFF_C000},
      '{3'd2, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0000_0000, 32'hFFFF_FC04},
      '{3'd3, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0003_F803},
      '{3'd3, 32'h8080_8080, 32'h8080_8080, 32'h0000_0000, 32'h0001_0000},
      '{3'd3, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFC_07FC, 32'h0000_0000},
      '{3'd3, 32'h7F00_00FF, 32'h8000_0001, 32'h0000_0000, 32'h0000_407F},
      '{3'd1, 32'h7F00_00FF, 32'h8000_0001, 32'h0000_0000, 32'hFFFF_C17F}
  };

  // Count cycles
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Compare every response with the head of the expected queue
  always @(negedge clk) begin
    if (rst_n && rsp.valid) begin
      expect_t item;
      if (expected.size() == 0) begin
        $error("response with nothing expected at cycle %0d", cycle);
        errors++;
      end else begin
        item = expected.pop_front();
        if (item.due != cycle) begin
          $error("seq %0d: response at cycle %0d, expected at %0d", item.seq, cycle, item.due);
          errors++;
        end
        if (rsp.half !== item.half || rsp.mask !== item.mask || rsp.meta.seq !== item.seq) begin
          $error("seq %0d: envelope mismatch", item.seq);
          errors++;
        end
        for (int l = 0; l < HalfLanes; l++) begin
          if (rsp.result[l] !== item.result[l] || rsp.pred[l] !== item.pred[l]) begin
            $error("seq %0d lane %0d: result %h pred %b, expected %h %b", item.seq, l,
                   rsp.result[l], rsp.pred[l], item.result[l], item.pred[l]);
            errors++;
          end
        end
        checked++;
      end
    end
  end

  initial begin
    errors = 0;
    checked = 0;
    req = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("tb_ksc_int_pipe: driving %0d half-warps", NumReqs);
    for (int unsigned i = 0; i < NumReqs; i++) begin
      @(posedge clk);
      #1;
      if ($urandom_range(0, 4) == 0) begin
        req = '0;
        @(posedge clk);
        #1;
      end
      drive_random(i);
      if (i % 1000 == 999) begin
        $display("tb_ksc_int_pipe: %0d driven, %0d checked, %0d errors", i + 1, checked, errors);
      end
    end

    // Send the worked IDP4 results, one case per half-warp in every lane
    $display("tb_ksc_int_pipe: %0d directed IDP4 cases", DirectedDots);
    for (int unsigned k = 0; k < DirectedDots; k++) begin
      logic [31:0] a[HalfLanes], b[HalfLanes], c[HalfLanes];
      logic [31:0] value;
      logic bit_pred;
      model_lane(OP_IDP4, DotCases[k].func, 1'b0, 1'b0, DotCases[k].a, DotCases[k].b, DotCases[k].c,
                 1'b0, 1'b0, value, bit_pred);
      if (value !== DotCases[k].result) begin
        $error("IDP4 case %0d: reference gives %h, worked value %h", k, value, DotCases[k].result);
        errors++;
      end
      for (int l = 0; l < HalfLanes; l++) begin
        a[l] = DotCases[k].a;
        b[l] = DotCases[k].b;
        c[l] = DotCases[k].c;
      end
      @(posedge clk);
      #1;
      drive_dot(NumReqs + k, DotCases[k].func, a, b, c);
    end

    // Send extreme bytes and accumulators near the wrap, every signedness in turn
    $display("tb_ksc_int_pipe: %0d IDP4 half-warps of extreme bytes", NumDotReqs);
    for (int unsigned k = 0; k < NumDotReqs; k++) begin
      logic [31:0] a[HalfLanes], b[HalfLanes], c[HalfLanes];
      for (int l = 0; l < HalfLanes; l++) begin
        a[l] = pick_bytes();
        b[l] = pick_bytes();
        c[l] = pick_addend();
      end
      @(posedge clk);
      #1;
      if ($urandom_range(0, 4) == 0) begin
        req = '0;
        @(posedge clk);
        #1;
      end
      drive_dot(NumReqs + DirectedDots + k, 3'(k % 4), a, b, c);
    end

    @(posedge clk);
    #1 req = '0;
    repeat (Latency + 2) @(posedge clk);
    if (expected.size() != 0) begin
      $error("%0d responses missing", expected.size());
      errors++;
    end
    if (checked != NumReqs + DirectedDots + NumDotReqs) begin
      $error("checked %0d of %0d", checked, NumReqs + DirectedDots + NumDotReqs);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "tb_ksc_int_pipe: FAIL, %0d errors", errors);
    end
    $display("tb_ksc_int_pipe: PASS, %0d half-warps checked", checked);
    $finish;
  end

endmodule
