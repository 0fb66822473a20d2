// Test-plan cover points of the IDP4 data

module ksc_cover_idp4
  import ksc_pkg::*;
  import ksc_isa_pkg::*;
(
  input logic      clk_i,
  input logic      rst_ni,
  input pipe_req_t req_i
);

  // Both operands hold a byte with its top bit set in the same position, where signedness matters
  function automatic logic any_high_pair(pipe_req_t req);
    logic hit = 1'b0;
    for (int l = 0; l < HalfLanes; l++)
      for (int i = 0; i < 4; i++) hit |= req.mask[l] && req.a[l][8*i+7] && req.b[l][8*i+7];
    return hit;
  endfunction

  // The sum leaves the signed 32-bit range, so it wraps
  function automatic logic any_wrap(pipe_req_t req);
    logic hit = 1'b0;
    for (int l = 0; l < HalfLanes; l++) begin
      longint sum = longint'($signed(req.c[l]));
      for (int i = 0; i < 4; i++) begin
        longint x = req.func[0] ? longint'(req.a[l][8*i+:8]) : longint'($signed(req.a[l][8*i+:8]));
        longint y = req.func[1] ? longint'(req.b[l][8*i+:8]) : longint'($signed(req.b[l][8*i+:8]));
        sum += x * y;
      end
      hit |= req.mask[l] && (sum > longint'(32'sh7FFF_FFFF) || sum < -longint'(33'sh0_8000_0000));
    end
    return hit;
  endfunction

  logic live;

  assign live = req_i.valid && req_i.mask != '0 && req_i.opcode == OP_IDP4;

  idp4_signed_signed_high_bytes: cover property (@(posedge clk_i) disable iff (!rst_ni)
    live && req_i.func[1:0] == 2'd0 && any_high_pair(req_i));
  idp4_unsigned_signed_high_bytes: cover property (@(posedge clk_i) disable iff (!rst_ni)
    live && req_i.func[1:0] == 2'd1 && any_high_pair(req_i));
  idp4_signed_unsigned_high_bytes: cover property (@(posedge clk_i) disable iff (!rst_ni)
    live && req_i.func[1:0] == 2'd2 && any_high_pair(req_i));
  idp4_unsigned_unsigned_high_bytes: cover property (@(posedge clk_i) disable iff (!rst_ni)
    live && req_i.func[1:0] == 2'd3 && any_high_pair(req_i));
  idp4_wraps: cover property (@(posedge clk_i) disable iff (!rst_ni)
    live && any_wrap(req_i));

endmodule
