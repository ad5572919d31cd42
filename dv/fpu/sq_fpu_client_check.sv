module sq_fpu_client_check
  import sq_pkg::*;
#(
    parameter string NAME = "",
    parameter string VECTORS = "",
    parameter int unsigned SEED = 1,
    parameter int unsigned IDLE_PERCENT = 30
) (
    input logic i_clk,
    input logic i_rst_n,
    output logic o_req_valid,
    output fpu_req_t o_req,
    input logic i_req_ready,
    input fpu_rsp_t i_rsp,
    output logic o_done,
    output int unsigned o_checked,
    output int unsigned o_errors
);

  localparam int unsigned TAGS = 2 ** FPU_TAG_W;

  fpu_req_t requests_q[$];
  logic [FP_W-1:0] expected_q[$];
  logic [TAGS-1:0] pending;
  logic [FP_W-1:0] pending_y[TAGS];
  fop_e pending_op[TAGS];
  longint unsigned pending_cycle[TAGS];
  longint unsigned cycle;
  // the counts start at zero and are kept across the mid-traffic reset
  /* verilator lint_off PROCASSINIT */
  int unsigned checked = 0;
  int unsigned errors = 0;
  /* verilator lint_on PROCASSINIT */
  int unsigned next;
  logic [31:0] next_tag;

  function automatic int unsigned latency_of(fop_e op);
    case (op)
      FOP_ADD, FOP_SUB: return FPU_ADD_LAT;
      FOP_MUL: return FPU_MUL_LAT;
      FOP_RECIP: return FPU_RECIP_LAT;
      FOP_RSQRT: return FPU_RSQRT_LAT;
      default: return FPU_MAG2_LAT;
    endcase
  endfunction

  // vectors
  initial begin
    int fd;
    logic [2:0] op;
    fpu_req_t request;
    logic [FP_W-1:0] expected;
    fd = $fopen(VECTORS, "r");
    if (fd == 0) begin
      $fatal(1, "%s: cannot open %s", NAME, VECTORS);
    end
    request = '0;
    while ($fscanf(
        fd, "%d %h %h %h\n", op, request.a, request.b, expected
    ) == 4) begin
      request.op = fop_e'(op);
      requests_q.push_back(request);
      expected_q.push_back(expected);
    end
    $fclose(fd);
    if (requests_q.size() == 0) begin
      $fatal(1, "%s: no vectors in %s", NAME, VECTORS);
    end
    void'($urandom(SEED));
  end

  // Requests are held until accepted, with random gaps between them. A reset restarts the list
  // and forgets outstanding requests, and the first request is already presented during reset.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      fpu_req_t request;
      request = requests_q[0];
      request.tag = '0;
      o_req_valid <= 1'b1;
      o_req <= request;
      cycle <= 0;
      next <= 1;
      next_tag <= 1;
      pending <= '0;
      if (i_req_ready) begin
        $display("%s: request accepted during reset", NAME);
        errors <= errors + 1;
      end
    end else begin
      logic [TAGS-1:0] pending_now;
      pending_now = pending;
      cycle <= cycle + 1;

      if (i_rsp.valid) begin
        if (!pending_now[i_rsp.tag]) begin
          $display("%s: response with tag %0d that is not outstanding", NAME, i_rsp.tag);
          errors <= errors + 1;
        end else begin
          pending_now[i_rsp.tag] = 1'b0;
          checked <= checked + 1;
          if (i_rsp.y !== pending_y[i_rsp.tag] ||
              cycle - pending_cycle[i_rsp.tag] != longint'(latency_of(
                  pending_op[i_rsp.tag]
              ))) begin
            if (errors < 10) begin
              $display("%s: %s tag %0d gave %h after %0d cycles, expected %h after %0d", NAME,
                       pending_op[i_rsp.tag].name(), i_rsp.tag, i_rsp.y,
                       cycle - pending_cycle[i_rsp.tag], pending_y[i_rsp.tag], latency_of(
                       pending_op[i_rsp.tag]));
            end
            errors <= errors + 1;
          end
        end
      end

      if (o_req_valid && i_req_ready) begin
        if (pending_now[o_req.tag]) begin
          $fatal(1, "%s: tag %0d reused while outstanding", NAME, o_req.tag);
        end
        pending_now[o_req.tag] = 1'b1;
        pending_y[o_req.tag] <= expected_q[next-1];
        pending_op[o_req.tag] <= o_req.op;
        pending_cycle[o_req.tag] <= cycle;
      end
      pending <= pending_now;

      if (!o_req_valid || i_req_ready) begin
        if (next < requests_q.size() && $urandom_range(99) >= IDLE_PERCENT) begin
          fpu_req_t request;
          request = requests_q[next];
          request.tag = FPU_TAG_W'(next_tag);
          o_req_valid <= 1'b1;
          o_req <= request;
          next <= next + 1;
          next_tag <= next_tag + 1;
        end else begin
          o_req_valid <= 1'b0;
        end
      end
    end
  end

  assign o_done = i_rst_n && next == requests_q.size() && !o_req_valid && pending == '0;

  assign o_checked = checked;
  assign o_errors = errors;

endmodule
