module sq_fpu
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [FPU_CLIENTS-1:0] i_req_valid,
    input fpu_req_t [FPU_CLIENTS-1:0] i_req,
    output logic [FPU_CLIENTS-1:0] o_req_ready,
    output fpu_rsp_t [FPU_CLIENTS-1:0] o_rsp
);

  localparam int unsigned CLIENT_W = $clog2(FPU_CLIENTS);
  localparam int unsigned SLOTS = FPU_MAX_LAT + 1;

  typedef enum logic [2:0] {
    UNIT_ADD   = 3'd0,
    UNIT_MUL   = 3'd1,
    UNIT_RECIP = 3'd2,
    UNIT_RSQRT = 3'd3,
    UNIT_MAG2  = 3'd4
  } unit_e;

  localparam int unsigned UNITS = 5;
  localparam int unsigned UNIT_LAT[UNITS] = '{
      FP_ADD_LAT,
      FP_MUL_LAT,
      FP_RECIP_LAT,
      FP_RSQRT_LAT,
      FP_MAG2_LAT
  };

  typedef struct packed {
    logic [CLIENT_W-1:0]  client;
    logic [FPU_TAG_W-1:0] tag;
  } owner_t;

  // reserved op codes go to the adder, so they are still answered once
  function automatic unit_e unit_of(fop_e op);
    case (op)
      FOP_MUL:   return UNIT_MUL;
      FOP_RECIP: return UNIT_RECIP;
      FOP_RSQRT: return UNIT_RSQRT;
      FOP_MAG2:  return UNIT_MAG2;
      default:   return UNIT_ADD;
    endcase
  endfunction

  function automatic int unsigned latency_of(fop_e op);
    case (op)
      FOP_MUL:   return FPU_MUL_LAT;
      FOP_RECIP: return FPU_RECIP_LAT;
      FOP_RSQRT: return FPU_RSQRT_LAT;
      FOP_MAG2:  return FPU_MAG2_LAT;
      default:   return FPU_ADD_LAT;
    endcase
  endfunction

  // result slots, bit i set when a response to the client is due in i cycles
  logic [FPU_CLIENTS-1:0][SLOTS-1:0] busy_r;
  logic [FPU_CLIENTS-1:0][SLOTS-1:0] busy_nxt;
  logic [FPU_CLIENTS-1:0] eligible;

  // nothing is accepted during reset
  always_comb begin
    for (int c = 0; c < FPU_CLIENTS; c++) begin
      eligible[c] = i_rst_n && i_req_valid[c] && !busy_r[c][latency_of(i_req[c].op)];
    end
  end

  // round robin among eligible clients
  logic [CLIENT_W-1:0] prio_r;
  logic [CLIENT_W-1:0] grant_client;
  logic grant_any;

  always_comb begin
    grant_any = 1'b0;
    grant_client = prio_r;
    for (int offset = FPU_CLIENTS - 1; offset >= 0; offset--) begin
      logic [CLIENT_W:0] client;
      client = {1'b0, prio_r} + (CLIENT_W + 1)'(offset);
      if (client >= (CLIENT_W + 1)'(FPU_CLIENTS)) begin
        client = client - (CLIENT_W + 1)'(FPU_CLIENTS);
      end
      if (eligible[client[CLIENT_W-1:0]]) begin
        grant_any = 1'b1;
        grant_client = client[CLIENT_W-1:0];
      end
    end
  end

  always_comb begin
    o_req_ready = '0;
    o_req_ready[grant_client] = grant_any;
  end

  always_comb begin
    for (int c = 0; c < FPU_CLIENTS; c++) begin
      busy_nxt[c] = busy_r[c];
      if (o_req_ready[c] && i_req_valid[c]) begin
        busy_nxt[c][latency_of(i_req[c].op)] = 1'b1;
      end
      busy_nxt[c] = busy_nxt[c] >> 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      prio_r <= '0;
    end else begin
      busy_r <= busy_nxt;
      if (grant_any) begin
        prio_r <= grant_client == CLIENT_W'(FPU_CLIENTS - 1) ? '0 : grant_client + 1'b1;
      end
    end
  end

  // issue register
  logic issue_valid_r;
  unit_e issue_unit_r;
  logic issue_sub_r;
  owner_t issue_owner_r;
  logic [FP_W-1:0] issue_a_r;
  logic [FP_W-1:0] issue_b_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
      issue_unit_r  <= UNIT_ADD;
    end else begin
      issue_valid_r <= grant_any;
      issue_unit_r  <= unit_of(i_req[grant_client].op);
    end
  end

  always_ff @(posedge i_clk) begin
    issue_sub_r <= i_req[grant_client].op == FOP_SUB;
    issue_owner_r.client <= grant_client;
    issue_owner_r.tag <= i_req[grant_client].tag;
    issue_a_r <= i_req[grant_client].a;
    issue_b_r <= i_req[grant_client].b;
  end

  // operators
  logic [UNITS-1:0] unit_in_valid;
  logic [UNITS-1:0] unit_out_valid;
  logic [FP_W-1:0] unit_y[UNITS];

  always_comb begin
    unit_in_valid = '0;
    unit_in_valid[issue_unit_r] = issue_valid_r;
  end

  sq_fp_add u_add (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(unit_in_valid[UNIT_ADD]),
      .i_a(issue_a_r),
      .i_b(issue_b_r),
      .i_sub(issue_sub_r),
      .o_valid(unit_out_valid[UNIT_ADD]),
      .o_y(unit_y[UNIT_ADD])
  );

  sq_fp_mul u_mul (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(unit_in_valid[UNIT_MUL]),
      .i_a(issue_a_r),
      .i_b(issue_b_r),
      .o_valid(unit_out_valid[UNIT_MUL]),
      .o_y(unit_y[UNIT_MUL])
  );

  sq_fp_recip u_recip (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(unit_in_valid[UNIT_RECIP]),
      .i_x(issue_a_r),
      .o_valid(unit_out_valid[UNIT_RECIP]),
      .o_y(unit_y[UNIT_RECIP])
  );

  sq_fp_rsqrt u_rsqrt (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(unit_in_valid[UNIT_RSQRT]),
      .i_x(issue_a_r),
      .o_valid(unit_out_valid[UNIT_RSQRT]),
      .o_y(unit_y[UNIT_RSQRT])
  );

  // magnitude squared
  logic [1:0] square_valid;
  logic [FP_W-1:0] square_re;
  logic [FP_W-1:0] square_im;

  sq_fp_mul u_mag2_re (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(unit_in_valid[UNIT_MAG2]),
      .i_a(issue_a_r),
      .i_b(issue_a_r),
      .o_valid(square_valid[0]),
      .o_y(square_re)
  );

  sq_fp_mul u_mag2_im (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(unit_in_valid[UNIT_MAG2]),
      .i_a(issue_b_r),
      .i_b(issue_b_r),
      .o_valid(square_valid[1]),
      .o_y(square_im)
  );

  sq_fp_add u_mag2_add (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(square_valid[0]),
      .i_a(square_re),
      .i_b(square_im),
      .i_sub(1'b0),
      .o_valid(unit_out_valid[UNIT_MAG2]),
      .o_y(unit_y[UNIT_MAG2])
  );

  // owners travel beside each operator
  owner_t unit_owner[UNITS];

  for (genvar u = 0; u < UNITS; u++) begin : g_owner
    owner_t owner_hold_r[UNIT_LAT[u]];

    always_ff @(posedge i_clk) begin
      owner_hold_r[0] <= issue_owner_r;
      for (int i = 1; i < UNIT_LAT[u]; i++) begin
        owner_hold_r[i] <= owner_hold_r[i-1];
      end
    end

    assign unit_owner[u] = owner_hold_r[UNIT_LAT[u]-1];
  end

  // response register
  fpu_rsp_t [FPU_CLIENTS-1:0] rsp_nxt;
  fpu_rsp_t [FPU_CLIENTS-1:0] rsp_r;

  always_comb begin
    for (int c = 0; c < FPU_CLIENTS; c++) begin
      rsp_nxt[c] = '0;
      for (int u = 0; u < UNITS; u++) begin
        if (unit_out_valid[u] && unit_owner[u].client == CLIENT_W'(c)) begin
          rsp_nxt[c].valid = 1'b1;
          rsp_nxt[c].tag = unit_owner[u].tag;
          rsp_nxt[c].y = unit_y[u];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < FPU_CLIENTS; c++) begin
      if (!i_rst_n) begin
        rsp_r[c].valid <= 1'b0;
      end else begin
        rsp_r[c].valid <= rsp_nxt[c].valid;
      end
      rsp_r[c].tag <= rsp_nxt[c].tag;
      rsp_r[c].y   <= rsp_nxt[c].y;
    end
  end

  assign o_rsp = rsp_r;

`ifndef SYNTHESIS
  logic [FPU_CLIENTS-1:0][7:0] outstanding_r;
  logic was_reset_r;

  always_ff @(posedge i_clk) begin
    was_reset_r <= !i_rst_n;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      for (int c = 0; c < FPU_CLIENTS; c++) begin
        outstanding_r[c] <= outstanding_r[c] + 8'(o_req_ready[c] && i_req_valid[c]) -
            8'(o_rsp[c].valid);
      end
    end
  end

  for (genvar c = 0; c < FPU_CLIENTS; c++) begin : g_check
    logic [UNITS-1:0] unit_for_client;
    logic [CLIENT_W:0] passed_over_r;
    logic [7:0] waiting_r;

    // cycles in a row eligible without a grant, and valid without a grant
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        passed_over_r <= '0;
        waiting_r <= '0;
      end else begin
        passed_over_r <= eligible[c] && !o_req_ready[c] ? passed_over_r + 1'b1 : '0;
        waiting_r <= i_req_valid[c] && !o_req_ready[c] ? waiting_r + 1'b1 : '0;
      end
    end

    always_comb begin
      for (int u = 0; u < UNITS; u++) begin
        unit_for_client[u] = unit_out_valid[u] && unit_owner[u].client == CLIENT_W'(c);
      end
    end

    no_result_collision :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(unit_for_client))
    else $error("sq_fpu two results for client %0d in one cycle", c);
    response_in_reserved_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp[c].valid == busy_r[c][0])
    else $error("sq_fpu response for client %0d outside its reserved slot", c);
    every_request_answered_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(outstanding_r[c]) == $countones(
        busy_r[c]
    ))
    else $error("sq_fpu outstanding count of client %0d differs from its reserved slots", c);
    // every other client is served at most once before this one
    granted_in_round :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(passed_over_r) < FPU_CLIENTS)
    else $error("sq_fpu client %0d passed over by the round robin", c);
    // its own reserved slots drain within FPU_MAX_LAT cycles, then a round of the pointer
    accepted_in_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(waiting_r) < FPU_MAX_LAT + FPU_CLIENTS)
    else $error("sq_fpu request of client %0d not accepted within its bound", c);
    op_defined :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[c] |-> i_req[c].op inside {FOP_ADD, FOP_SUB, FOP_MUL, FOP_RECIP, FOP_RSQRT,
                                               FOP_MAG2})
    else $error("sq_fpu reserved op code on client %0d", c);
  end

  issue_unit_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) was_reset_r |-> issue_unit_r == UNIT_ADD)
  else $error("sq_fpu issue unit not reset");
  one_issue_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_req_ready))
  else $error("sq_fpu more than one request accepted");
  magnitude_squares_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) square_valid[0] == square_valid[1])
  else $error("sq_fpu magnitude squares out of step");
`endif

endmodule
