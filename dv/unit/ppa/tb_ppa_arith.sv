// ============================================================================
// tb_ppa_arith.sv  PPA FI32 and MXFP8 arithmetic against model vectors
// ============================================================================
module tb_ppa_arith;
  import cpr_pkg::*;
  import cpr_ppa_pkg::*;

  localparam int unsigned MAX_VECTORS = 32768;

  logic clk = 1'b0;
  always #1 clk = !clk;

  // ==========================================================================
  // Vectors
  // ==========================================================================
  logic [3:0]  op_v    [MAX_VECTORS];
  fi32_t       a_v     [MAX_VECTORS];
  logic [31:0] b_v     [MAX_VECTORS];
  fi32_t       want_v  [MAX_VECTORS];
  int          count;

  task automatic load(string path);
    int    fd;
    string line;
    logic [3:0] op;
    logic [31:0] a, b, want;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_ppa_arith: cannot open %s", path);
    count = 0;
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%h %h %h %h", op, a, b, want) != 4) begin
        $fatal(1, "tb_ppa_arith: bad line %s", line);
      end
      op_v[count]   = op;
      a_v[count]    = a;
      b_v[count]    = b;
      want_v[count] = want;
      count++;
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Units
  // ==========================================================================
  logic signed [FRAC_W:0] add_a;
  xexp_t                  add_a_exp;
  logic signed [FRAC_W:0] add_b;
  xexp_t                  add_b_exp;
  logic                   add_mask;
  logic                   add_negate;
  logic signed [FRAC_W:0] add_b_neg;
  fi32_t                  add_result;
  fi32_t                  a_in;
  logic [31:0]            b_in;
  logic [3:0]             op_in;
  fi32_t                  b_fi32;
  logic signed [8:0]      mx_elem;
  xexp_t                  mx_exp;
  mx_value_t              fp8_value;
  fi32_t                  fp8_in;
  logic                   mul_mask;
  fi32_t                  mul_result;
  fi32_t                  mulmx_result;

  always_comb begin
    b_fi32    = b_in;
    // MXFP8 operand: code in bits 7:0, X in 15:8, masked input in bit 16
    fp8_value = e4m3_operand(b_in[7:0], bexp_t'(b_in[15:8]));
    fp8_in    = (b_in[16] && b_in[7:0] == E4M3_MASK) ? FI32_MASK :
                e4m3_value(b_in[7:0], bexp_t'(b_in[15:8]));
    if (op_in inside {4'd6, 4'd7}) begin
      mx_elem = 9'(fp8_value.elem);
      mx_exp  = xexp_t'(fp8_value.exp);
    end else begin
      mx_elem = 9'(signed'(b_in[7:0]));
      mx_exp  = xexp_t'(signed'(b_in[15:8]));
    end
    add_a     = (FRAC_W + 1)'(a_in.frac);
    add_a_exp = xexp_t'(a_in.exp);
    add_mask  = (a_in == FI32_MASK) || (!(op_in inside {4'd4, 4'd7}) && b_fi32 == FI32_MASK);
    add_negate = (op_in == 4'd1);
    mul_mask  = (a_in == FI32_MASK) || (op_in == 2 && b_fi32 == FI32_MASK);
    case (op_in)
      4'd1:    begin add_b = (FRAC_W + 1)'(b_fi32.frac);  add_b_exp = xexp_t'(b_fi32.exp); end
      4'd4, 4'd7: begin add_b = (FRAC_W + 1)'(mx_elem); add_b_exp = mx_exp; end
      default: begin add_b = (FRAC_W + 1)'(b_fi32.frac);  add_b_exp = xexp_t'(b_fi32.exp); end
    endcase
    // The input stage: the converted element is the value and a is the bias
    if (op_in == 4'd5) begin
      add_a     = (FRAC_W + 1)'(fp8_in.frac);
      add_a_exp = xexp_t'(fp8_in.exp);
      add_b     = (FRAC_W + 1)'(a_in.frac);
      add_b_exp = xexp_t'(a_in.exp);
      add_mask  = (fp8_in == FI32_MASK) || (a_in == FI32_MASK);
    end
    add_b_neg = add_negate ? -add_b : add_b;
  end

  cpr_ppa_fi32_add u_add (
    .i_clk   (clk),
    .i_a     (add_a),
    .i_a_exp (add_a_exp),
    .i_a_lead($bits(u_add.i_a_lead)'(lead_signs(LEAD_MAX_W'(add_a), FRAC_W + 1))),
    .i_b     (add_b),
    .i_b_exp (add_b_exp),
    .i_b_lead($bits(u_add.i_b_lead)'(lead_signs(LEAD_MAX_W'(add_b_neg), FRAC_W + 1))),
    .i_b_negate(add_negate),
    .i_mask  (add_mask),
    .o_result(add_result)
  );

  cpr_ppa_fi32_mul u_mul (
    .i_clk   (clk),
    .i_a     (a_in.frac),
    .i_a_exp (xexp_t'(a_in.exp)),
    .i_b     (b_fi32.frac),
    .i_b_exp (xexp_t'(b_fi32.exp)),
    .i_mask  (mul_mask),
    .o_result(mul_result),
    .o_mask  ()
  );

  cpr_ppa_fi32_mul #(
    .B_W(9)
  ) u_mulmx (
    .i_clk   (clk),
    .i_a     (a_in.frac),
    .i_a_exp (xexp_t'(a_in.exp)),
    .i_b     (mx_elem),
    .i_b_exp (mx_exp),
    .i_mask  (a_in == FI32_MASK),
    .o_result(mulmx_result),
    .o_mask  ()
  );

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    string case_dir;
    int    errors;
    int    checked;
    if (!$value$plusargs("case=%s", case_dir)) case_dir = "dv/tests/cases/ppa_arith";
    load({case_dir, "/vectors.hex"});
    errors  = 0;
    checked = 0;
    for (int n = 0; n < count + ADD_LAT; n++) begin
      if (n < count) begin
        op_in = op_v[n];
        a_in  = a_v[n];
        b_in  = b_v[n];
      end
      @(posedge clk);
      @(negedge clk);
      if (n >= MUL_LAT - 1 && n - (MUL_LAT - 1) < count &&
          op_v[n-(MUL_LAT-1)] inside {4'd2, 4'd3, 4'd6}) begin
        int    j;
        fi32_t got;
        j   = n - (MUL_LAT - 1);
        got = (op_v[j] == 4'd2) ? mul_result : mulmx_result;
        checked++;
        if (got !== want_v[j]) begin
          errors++;
          if (errors < 20) $display("tb_ppa_arith: op %0d a %h b %h got %h want %h",
                                    op_v[j], a_v[j], b_v[j], got, want_v[j]);
        end
      end
      if (n >= ADD_LAT - 1 && n - (ADD_LAT - 1) < count &&
          op_v[n-(ADD_LAT-1)] inside {4'd0, 4'd1, 4'd4, 4'd5, 4'd7}) begin
        int j;
        j = n - (ADD_LAT - 1);
        checked++;
        if (add_result !== want_v[j]) begin
          errors++;
          if (errors < 20) $display("tb_ppa_arith: op %0d a %h b %h got %h want %h",
                                    op_v[j], a_v[j], b_v[j], add_result, want_v[j]);
        end
      end
    end
    if (errors != 0 || checked != count) begin
      $display("FAIL tb_ppa_arith: %0d of %0d vectors wrong, %0d checked", errors, count,
               checked);
      $fatal(1);
    end
    $display("PASS tb_ppa_arith: %0d vectors", checked);
    $finish;
  end

endmodule
