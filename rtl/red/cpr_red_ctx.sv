// ============================================================================
// cpr_red_ctx.sv  Row contexts, FI32 add and vector words
// ============================================================================
module cpr_red_ctx
  import cpr_pkg::*;
  import cpr_cmd_pkg::*;
  import cpr_ppa_pkg::*;
  import cpr_red_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Command settings, stable while a command runs
  input logic                i_start,
  input reduce_e             i_kind,
  input logic   [ROWS_W-1:0] i_rows,
  input gaddr_t              i_out_base,
  input logic                i_abort,

  // Candidates
  input  logic  i_cand_valid,
  input  cand_t i_cand,
  output logic  o_cand_pop,

  // Vector words
  output gb_wr_req_t o_wr_req,
  input  logic       i_wr_ready,

  output logic o_busy
);

  localparam int unsigned LANE_W = $clog2(FI32_PER_WORD);
  localparam int unsigned VWORD_W = $clog2(FI32_ROW_WORDS);

  typedef logic [BLOCK_W:0] rows_t;

  // ==========================================================================
  // Candidate intake
  // ==========================================================================
  // A maximum updates its context in the cycle it is taken. A sum waits
  // while its row is in the adder, which happens only when a tile has
  // fewer words than the add takes. No candidate is taken while the
  // group's vector words are pending, and an abort drops them all.
  logic [KEY_W-1:0] ctx_r  [BLOCK];
  logic [BLOCK-1:0] busy_r;
  logic             hold_r;
  logic             is_max;
  logic             hazard;
  logic             take;
  logic             apply;
  logic [KEY_W-1:0] ctx_old;
  sum_pay_t         cand_sum;

  assign is_max     = (i_kind == RED_MAX);
  assign hazard     = !is_max && busy_r[i_cand.cls.row];
  assign take       = i_cand_valid && (i_abort || (!hold_r && !hazard));
  assign apply      = take && !i_abort;
  assign o_cand_pop = take;
  assign ctx_old    = ctx_r[i_cand.cls.row];
  assign cand_sum   = sum_pay_t'(i_cand.pay[SUM_PAY_W-1:0]);

  // ==========================================================================
  // Add pipeline
  // ==========================================================================
  // U0 reads the context, U1 counts its leading sign bits, and the adder
  // returns the rounded sum ADD_LAT cycles later.
  typedef struct packed {
    logic             valid;
    logic [ROW_W-1:0] row;
  } add_tag_t;

  add_tag_t                u0_tag_r;
  fi32_t                   u0_run_r;
  sum_pay_t                u0_sum_r;
  add_tag_t                u1_tag_r;
  fi32_t                   u1_run_r;
  logic [ADD_LEAD_W-1:0]   u1_lead_r;
  sum_pay_t                u1_sum_r;
  add_tag_t                add_tag_r [ADD_LAT];
  fi32_t                   add_sum;
  add_tag_t                back;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u0_tag_r.valid <= 1'b0;
      u1_tag_r.valid <= 1'b0;
      for (int s = 0; s < int'(ADD_LAT); s++) begin
        add_tag_r[s].valid <= 1'b0;
      end
    end else begin
      u0_tag_r.valid     <= apply && !is_max;
      u1_tag_r.valid     <= u0_tag_r.valid;
      add_tag_r[0].valid <= u1_tag_r.valid;
      for (int s = 1; s < int'(ADD_LAT); s++) begin
        add_tag_r[s].valid <= add_tag_r[s-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    u0_tag_r.row     <= i_cand.cls.row;
    u0_run_r         <= i_cand.cls.fresh ? FI32_ZERO : fi32_t'(ctx_old);
    u0_sum_r         <= cand_sum;
    u1_tag_r.row     <= u0_tag_r.row;
    u1_run_r         <= u0_run_r;
    u1_lead_r        <= ADD_LEAD_W'(lead_signs(LEAD_MAX_W'($signed(u0_run_r.frac)), ADD_OP_W));
    u1_sum_r         <= u0_sum_r;
    add_tag_r[0].row <= u1_tag_r.row;
    for (int s = 1; s < int'(ADD_LAT); s++) begin
      add_tag_r[s].row <= add_tag_r[s-1].row;
    end
  end

  cpr_ppa_fi32_add #(
    .OP_W(ADD_OP_W)
  ) u_add (
    .i_clk     (i_clk),
    .i_a       (ADD_OP_W'($signed(u1_run_r.frac))),
    .i_a_exp   (xexp_t'($signed(u1_run_r.exp))),
    .i_a_lead  (u1_lead_r),
    .i_b       (ADD_OP_W'($signed(u1_sum_r.sum))),
    .i_b_exp   (xexp_t'($signed(u1_sum_r.exp))),
    .i_b_lead  (u1_sum_r.lead),
    .i_b_negate(1'b0),
    .i_mask    (1'b0),
    .o_result  (add_sum)
  );

  assign back = add_tag_r[ADD_LAT-1];

  // ==========================================================================
  // Contexts
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (apply && is_max) begin
      ctx_r[i_cand.cls.row] <= key_max(i_cand.cls.fresh ? KEY_MASK : ctx_old,
                                       i_cand.pay[KEY_W-1:0]);
    end
    if (back.valid) begin
      ctx_r[back.row] <= add_sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      for (int r = 0; r < int'(BLOCK); r++) begin
        if (apply && !is_max && i_cand.cls.row == ROW_W'(r)) begin
          busy_r[r] <= 1'b1;
        end else if (back.valid && back.row == ROW_W'(r)) begin
          busy_r[r] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Vector words
  // ==========================================================================
  // After the group's last word every context is final once the adder has
  // drained. Word j of the group holds rows j x FI32_PER_WORD upwards.
  logic [ROWS_W-1:0]  rows_left_r;
  logic [VWORD_W-1:0] vword_r;
  gaddr_t             out_addr_r;
  logic               wr_valid_r;
  gaddr_t             wr_addr_r;
  word_t              wr_data_r;
  rows_t              group_rows;
  logic [VWORD_W-1:0] last_vword;
  logic               write;
  word_t              vdata;

  assign group_rows = (rows_left_r >= ROWS_W'(BLOCK)) ? rows_t'(BLOCK) : rows_t'(rows_left_r);
  assign last_vword = VWORD_W'((group_rows - rows_t'(1)) >> LANE_W);
  assign write      = hold_r && !i_abort && (is_max || busy_r == '0) &&
                      (!wr_valid_r || i_wr_ready);

  always_comb begin
    vdata = '0;
    for (int l = 0; l < int'(FI32_PER_WORD); l++) begin
      rows_t            row;
      logic [KEY_W-1:0] value;
      row   = rows_t'(vword_r) * rows_t'(FI32_PER_WORD) + rows_t'(l);
      value = ctx_r[ROW_W'(row)];
      if (row < group_rows) begin
        vdata[l*FI32_W+:FI32_W] = is_max ? fi32_of_key(value) : value;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r     <= 1'b0;
      wr_valid_r <= 1'b0;
    end else begin
      if (i_start || i_abort) begin
        hold_r <= 1'b0;
      end else if (apply && i_cand.cls.group_end) begin
        hold_r <= 1'b1;
      end else if (write && vword_r == last_vword) begin
        hold_r <= 1'b0;
      end
      if (write) begin
        wr_valid_r <= 1'b1;
      end else if (i_wr_ready) begin
        wr_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      rows_left_r <= i_rows;
      out_addr_r  <= i_out_base;
    end else if (write) begin
      out_addr_r <= out_addr_r + gaddr_t'(1);
      if (vword_r == last_vword) begin
        rows_left_r <= rows_left_r - ROWS_W'(group_rows);
      end
    end
    if (apply && i_cand.cls.group_end) begin
      vword_r <= '0;
    end else if (write) begin
      vword_r <= vword_r + VWORD_W'(1);
    end
    if (write) begin
      wr_addr_r <= out_addr_r;
      wr_data_r <= vdata;
    end
  end

  assign o_wr_req = '{valid: wr_valid_r, addr: wr_addr_r, data: wr_data_r};
  assign o_busy   = hold_r || wr_valid_r || (busy_r != '0) || u0_tag_r.valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_wr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req.valid && !i_wr_ready |=> o_wr_req.valid && $stable(
    {o_wr_req.addr, o_wr_req.data}
  ));

  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(apply && is_max && back.valid));

  a_back_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    back.valid |-> busy_r[back.row]);

  a_rows_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold_r |-> rows_left_r != '0);

endmodule
