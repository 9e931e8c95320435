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
  input logic    i_start,
  input reduce_e i_kind,
  input gaddr_t  i_out_base,
  input logic    i_abort,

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

  typedef logic [ROW_W-1:0]  row_t;
  typedef logic [LANE_W-1:0] lane_t;

  // ==========================================================================
  // Candidate stage
  // ==========================================================================
  // A candidate reads its context in the cycle it leaves the queue and is
  // applied in the next. While it waits, the read is issued again, because
  // the register file holds its read data for one cycle only.
  logic             is_max;
  logic [BLOCK-1:0] busy_r;
  logic             cand_valid_r;
  cand_t            cand_r;
  logic             hazard;
  logic             emit_here;
  logic             emit_wait;
  logic             go;
  logic             apply;
  logic             take;
  logic [KEY_W-1:0] ctx_value;
  logic [KEY_W-1:0] max_value;
  sum_pay_t         cand_sum;
  logic             emit_pend_r;
  logic             wr_valid_r;

  assign is_max     = (i_kind == RED_MAX);
  assign hazard     = !is_max && busy_r[cand_r.cls.row];
  assign emit_here  = cand_r.cls.last &&
                      (cand_r.cls.row[LANE_W-1:0] == '1 || cand_r.cls.tile_end);
  // A sum reaches the vector word after the adder, which cannot stall, so
  // it starts only when the word register will be free when it arrives
  assign emit_wait  = emit_here && ((wr_valid_r && !i_wr_ready) || (!is_max && emit_pend_r));
  assign go         = cand_valid_r && (i_abort || (!hazard && !emit_wait));
  assign apply      = go && !i_abort;
  assign take       = i_cand_valid && (!cand_valid_r || go);
  assign o_cand_pop = take;
  assign cand_sum   = sum_pay_t'(cand_r.pay[SUM_PAY_W-1:0]);
  assign max_value  = key_max(cand_r.cls.fresh ? KEY_MASK : ctx_value, cand_r.pay[KEY_W-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
    end else if (take) begin
      cand_valid_r <= 1'b1;
    end else if (go) begin
      cand_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      cand_r <= i_cand;
    end
  end

  // ==========================================================================
  // Add pipeline
  // ==========================================================================
  // U0 takes the context, U1 counts its leading sign bits, and the adder
  // returns the rounded sum ADD_LAT cycles later.
  typedef struct packed {
    logic valid;
    row_t row;
    logic last;
    logic tile_end;
  } add_tag_t;

  add_tag_t              u0_tag_r;
  fi32_t                 u0_run_r;
  sum_pay_t              u0_sum_r;
  add_tag_t              u1_tag_r;
  fi32_t                 u1_run_r;
  logic [ADD_LEAD_W-1:0] u1_lead_r;
  sum_pay_t              u1_sum_r;
  add_tag_t              add_tag_r [ADD_LAT];
  fi32_t                 add_sum;
  add_tag_t              back;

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
    u0_tag_r.row           <= cand_r.cls.row;
    u0_tag_r.last          <= cand_r.cls.last;
    u0_tag_r.tile_end      <= cand_r.cls.tile_end;
    u0_run_r               <= cand_r.cls.fresh ? FI32_ZERO : fi32_t'(ctx_value);
    u0_sum_r               <= cand_sum;
    u1_tag_r.row           <= u0_tag_r.row;
    u1_tag_r.last          <= u0_tag_r.last;
    u1_tag_r.tile_end      <= u0_tag_r.tile_end;
    u1_run_r               <= u0_run_r;
    u1_lead_r              <= ADD_LEAD_W'(lead_signs(LEAD_MAX_W'($signed(u0_run_r.frac)), ADD_OP_W));
    u1_sum_r               <= u0_sum_r;
    add_tag_r[0].row       <= u1_tag_r.row;
    add_tag_r[0].last      <= u1_tag_r.last;
    add_tag_r[0].tile_end  <= u1_tag_r.tile_end;
    for (int s = 1; s < int'(ADD_LAT); s++) begin
      add_tag_r[s].row       <= add_tag_r[s-1].row;
      add_tag_r[s].last      <= add_tag_r[s-1].last;
      add_tag_r[s].tile_end  <= add_tag_r[s-1].tile_end;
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      for (int r = 0; r < int'(BLOCK); r++) begin
        if (apply && !is_max && cand_r.cls.row == row_t'(r)) begin
          busy_r[r] <= 1'b1;
        end else if (back.valid && back.row == row_t'(r)) begin
          busy_r[r] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Contexts
  // ==========================================================================
  // A read that meets a write of its row in the same cycle returns the old
  // value, so the written value is taken instead in the next cycle.
  logic             ctx_re;
  row_t             ctx_raddr;
  logic [KEY_W-1:0] ctx_rdata;
  logic             ctx_we;
  row_t             ctx_waddr;
  logic [KEY_W-1:0] ctx_wdata;
  logic             bypass_r;
  logic [KEY_W-1:0] bypass_value_r;

  assign ctx_re    = take || (cand_valid_r && !go);
  assign ctx_raddr = take ? i_cand.cls.row : cand_r.cls.row;
  assign ctx_we    = (apply && is_max) || back.valid;
  assign ctx_waddr = back.valid ? back.row : cand_r.cls.row;
  assign ctx_wdata = back.valid ? add_sum : max_value;
  assign ctx_value = bypass_r ? bypass_value_r : ctx_rdata;

  cpr_ram_1r1w #(
    .WIDTH(KEY_W),
    .DEPTH(BLOCK),
    .MACRO(1'b1)
  ) u_ctx (
    .i_clk  (i_clk),
    .i_re   (ctx_re),
    .i_raddr(ctx_raddr),
    .o_rdata(ctx_rdata),
    .i_we   (ctx_we),
    .i_waddr(ctx_waddr),
    .i_wdata(ctx_wdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bypass_r <= 1'b0;
    end else begin
      bypass_r <= ctx_re && ctx_we && (ctx_raddr == ctx_waddr);
    end
  end

  always_ff @(posedge i_clk) begin
    bypass_value_r <= ctx_wdata;
  end

  // ==========================================================================
  // Vector words
  // ==========================================================================
  // A row's final value goes to its lane of the staged word. The word is
  // written when its last lane or the group's last row arrives, and the
  // staged word starts again from zero, so that lanes past the last row
  // are zero.
  logic   capture;
  logic   emit;
  lane_t  capture_lane;
  fi32_t  capture_value;
  fi32_t  stage_r       [FI32_PER_WORD-1];
  word_t  staged;
  gaddr_t out_addr_r;
  gaddr_t wr_addr_r;
  word_t  wr_data_r;

  always_comb begin
    capture       = !i_abort && ((apply && is_max && cand_r.cls.last) || (back.valid && back.last));
    capture_lane  = back.valid ? back.row[LANE_W-1:0] : cand_r.cls.row[LANE_W-1:0];
    capture_value = back.valid ? add_sum : fi32_of_key(max_value);
    emit          = capture && (capture_lane == '1 ||
                                (back.valid ? back.tile_end : cand_r.cls.tile_end));
    for (int l = 0; l < int'(FI32_PER_WORD) - 1; l++) begin
      staged[l*FI32_W+:FI32_W] = (capture_lane == lane_t'(l)) ? capture_value : stage_r[l];
    end
    staged[WORD_W-1-:FI32_W] = (capture_lane == '1) ? capture_value : FI32_ZERO;
  end

  // A capture into the last lane always emits the word, so that lane needs
  // no register
  always_ff @(posedge i_clk) begin
    if (i_start || emit) begin
      for (int l = 0; l < int'(FI32_PER_WORD) - 1; l++) begin
        stage_r[l] <= FI32_ZERO;
      end
    end else if (capture) begin
      for (int l = 0; l < int'(FI32_PER_WORD) - 1; l++) begin
        if (capture_lane == lane_t'(l)) begin
          stage_r[l] <= capture_value;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r  <= 1'b0;
      emit_pend_r <= 1'b0;
    end else begin
      if (emit) begin
        wr_valid_r <= 1'b1;
      end else if (i_wr_ready) begin
        wr_valid_r <= 1'b0;
      end
      if (apply && !is_max && emit_here) begin
        emit_pend_r <= 1'b1;
      end else if (back.valid && back.last &&
                   (back.row[LANE_W-1:0] == '1 || back.tile_end)) begin
        emit_pend_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      out_addr_r <= i_out_base;
    end else if (emit) begin
      out_addr_r <= out_addr_r + gaddr_t'(1);
    end
    if (emit) begin
      wr_addr_r <= out_addr_r;
      wr_data_r <= staged;
    end
  end

  assign o_wr_req = '{valid: wr_valid_r, addr: wr_addr_r, data: wr_data_r};
  assign o_busy   = cand_valid_r || wr_valid_r || (busy_r != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_wr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req.valid && !i_wr_ready |=> o_wr_req.valid && $stable(
    {o_wr_req.addr, o_wr_req.data}
  ));

  a_emit_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit |-> !wr_valid_r || i_wr_ready);

  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(apply && is_max && back.valid));

  a_back_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    back.valid |-> busy_r[back.row]);

  a_pop_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown({cand_valid_r, go, take}));

endmodule
