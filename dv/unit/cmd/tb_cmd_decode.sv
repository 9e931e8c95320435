// ============================================================================
// tb_cmd_decode.sv  Decoder test against the reference checks
// ============================================================================

module tb_cmd_decode;

  import cpr_pkg::*;
  import cmd_ref_pkg::*;
  import cmd_gen_pkg::*;

  localparam int unsigned NUM_CMDS = 20000;
  localparam int unsigned META_W = 16;
  localparam int unsigned WATCHDOG = 40 * NUM_CMDS;
  localparam int unsigned MODEL_CASE_WORDS = 21;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     in_valid;
  logic                     in_ready;
  cmd_t                     in_cmd;
  logic                     in_first;
  logic        [META_W-1:0] in_meta;
  logic                     out_valid;
  logic                     out_ready;
  cmd_t                     out_cmd;
  logic                     out_first;
  logic        [META_W-1:0] out_meta;
  logic                     out_malformed;
  logic                     out_unsupported;
  region_set_t              out_rd;
  region_set_t              out_wr;

  always #1 clk = ~clk;

  cpr_cmd_decode #(
    .META_W(META_W)
  ) dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_valid      (in_valid),
    .o_ready      (in_ready),
    .i_cmd        (in_cmd),
    .i_first      (in_first),
    .i_meta       (in_meta),
    .o_valid      (out_valid),
    .i_ready      (out_ready),
    .o_cmd        (out_cmd),
    .o_first      (out_first),
    .o_meta       (out_meta),
    .o_malformed  (out_malformed),
    .o_unsupported(out_unsupported),
    .o_rd_regions (out_rd),
    .o_wr_regions (out_wr)
  );

  // ==========================================================================
  // Expected results in order
  // ==========================================================================
  typedef struct {
    cmd_t     cmd;
    bit       first;
    verdict_t verdict;
    bit       directed;
    bit       want_malformed;
    string    name;
    bit       from_model;
    directed_t model;
  } expect_t;

  expect_t     expected   [$];
  int unsigned errors;
  int unsigned checked;
  int unsigned directed_checked;
  int unsigned model_checked;
  directed_t   cases            [$];
  int unsigned count_good [9];
  int unsigned count_bad  [9];
  int unsigned count_unsup[9];
  int          verdict_fd;
  string       verdict_path;
  int unsigned verdicts_written;

  // ==========================================================================
  // Floating-point fields in the random mix
  // ==========================================================================
  // A field counts as legal where the command is well formed with it set,
  // and as decisive where clearing it alone makes a malformed command well
  // formed.
  typedef enum int {
    FP_MM_OPERAND,
    FP_MM_OUT,
    FP_MM_COMB,
    FP_POST_IN,
    FP_POST_OUT,
    FP_POST_COMB,
    FP_RED_IN,
    FP_TMU_FMT,
    NUM_FP_FIELDS
  } fp_field_e;

  int unsigned fp_legal   [NUM_FP_FIELDS];
  int unsigned fp_decisive[NUM_FP_FIELDS];

  function automatic void count_fp(cmd_t c, verdict_t v);
    for (int f = 0; f < NUM_FP_FIELDS; f++) begin
      cmd_t     cleared;
      bit       set;
      verdict_t w;
      cleared = c;
      set     = 0;
      case (fp_field_e'(f))
        FP_MM_OPERAND: begin
          set = c[7:0] == 8'h03 && fld(c, 0, 18, 2) != 0;
          put(cleared, 0, 18, 2, 0);
        end
        FP_MM_OUT: begin
          set = c[7:0] == 8'h03 && fld(c, 0, 15, 2) == 3;
          put(cleared, 0, 15, 2, 0);
        end
        FP_MM_COMB: begin
          set = c[7:0] == 8'h03 && fld(c, 1, 31, 1) == 1;
          put(cleared, 1, 31, 1, 0);
        end
        FP_POST_IN: begin
          set = c[7:0] == 8'h04 && fld(c, 0, 15, 1) == 1;
          put(cleared, 0, 15, 1, 0);
        end
        FP_POST_OUT: begin
          set = c[7:0] == 8'h04 && fld(c, 0, 12, 2) == 3;
          put(cleared, 0, 12, 2, 0);
        end
        FP_POST_COMB: begin
          set = c[7:0] == 8'h04 && fld(c, 1, 31, 1) == 1;
          put(cleared, 1, 31, 1, 0);
        end
        FP_RED_IN: begin
          set = c[7:0] == 8'h05 && fld(c, 0, 15, 1) == 1;
          put(cleared, 0, 15, 1, 0);
        end
        default: begin
          set = c[7:0] == 8'h06 && fld(c, 0, 10, 2) != 0;
          put(cleared, 0, 10, 2, 0);
        end
      endcase
      if (set) begin
        w = check(cleared, 0);
        if (!v.malformed) fp_legal[f]++;
        else if (!w.malformed) fp_decisive[f]++;
      end
    end
  endfunction

  // ==========================================================================
  // Cases with the model's verdicts
  // ==========================================================================
  // The files are written by dv/unit/cmd/gen_cmd_cases.py, or by the probe
  // dv/unit/cmd/probe_cmd_cases.py, into the directory that +case names.
  logic [31:0] model_words[$];

  task automatic load_model_cases(ref directed_t cases[$]);
    string       dir;
    string       line;
    int          fd;
    int          count;
    int          at;
    logic [31:0] word;
    if (!$value$plusargs("case=%s", dir)) $fatal(1, "+case=<directory> is missing");
    fd = $fopen($sformatf("%s/cases_%0d.hex", dir, BLOCK), "r");
    if (fd == 0) $fatal(1, "%s/cases_%0d.hex is missing", dir, BLOCK);
    while ($fscanf(fd, "%h", word) == 1) model_words.push_back(word);
    $fclose(fd);
    count = model_words.size() > 0 ? int'(model_words[0]) : 0;
    if (count == 0) $fatal(1, "no readable case count in %s/cases_%0d.hex", dir, BLOCK);
    if (model_words.size() < 2 + count * MODEL_CASE_WORDS) begin
      $fatal(1, "%s/cases_%0d.hex is cut short", dir, BLOCK);
    end
    fd = $fopen($sformatf("%s/cases_%0d.txt", dir, BLOCK), "r");
    if (fd == 0) $fatal(1, "%s/cases_%0d.txt is missing", dir, BLOCK);

    at = 1;
    for (int n = 0; n < count; n++) begin
      directed_t d;
      cmd_t      c;
      int        index;
      string     name;
      c = '0;
      for (int dw = 0; dw < 16; dw++) put(c, dw, 0, 32, model_words[at+dw]);
      if (model_words[at+16] > 2) $fatal(1, "model case %0d has status %0d", n, model_words[at+16]);
      d.cmd         = c;
      d.malformed   = model_words[at+16] == 1;
      d.unsupported = model_words[at+16] == 2;
      d.rd          = {model_words[at+18][0], model_words[at+17]};
      d.wr          = {model_words[at+20][0], model_words[at+19]};
      d.from_model  = 1;
      d.model_index = n;
      if ($fgets(line, fd) == 0 || $sscanf(line, "%d %s", index, name) != 2 || index != n) begin
        $fatal(1, "case list does not match the model file at case %0d", n);
      end
      d.name = {"model ", name};
      cases.push_back(d);
      at += MODEL_CASE_WORDS;
    end
    $fclose(fd);

    // The count is repeated after the last case, so a file cut short fails
    if (model_words[at] !== 32'(count)) $fatal(1, "%s/cases_%0d.hex is cut short", dir, BLOCK);
  endtask

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR %0t: %s", $time, what);
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  initial begin
    int unsigned sent;
    int unsigned next_case;
    in_valid         = 1'b0;
    in_cmd           = '0;
    in_first         = 1'b0;
    in_meta          = '0;
    out_ready        = 1'b0;
    errors           = 0;
    checked          = 0;
    directed_checked = 0;
    model_checked    = 0;
    next_case        = 0;
    fp_directed(cases);
    load_model_cases(cases);
    verdicts_written = 0;
    verdict_fd       = 0;
    if ($value$plusargs("verdicts=%s", verdict_path)) begin
      verdict_fd = $fopen(verdict_path, "w");
      if (verdict_fd == 0) $fatal(1, "cannot write %s", verdict_path);
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Directed cases first, then the random mix
    sent = 0;
    while (sent < NUM_CMDS + cases.size()) begin
      @(posedge clk);
      if (in_valid && in_ready) begin
        sent++;
        in_valid <= 1'b0;
      end
      if ((!in_valid || in_ready) && sent < NUM_CMDS + cases.size() && chance(80)) begin
        bit      first;
        cmd_t    c;
        expect_t e;
        e.directed = next_case < cases.size();
        if (e.directed) begin
          // The model's decoder takes a JOB as the first command of its job
          c                = cases[next_case].cmd;
          first            = cases[next_case].from_model && c[7:0] == 8'h01;
          e.want_malformed = cases[next_case].malformed;
          e.name           = cases[next_case].name;
          e.from_model     = cases[next_case].from_model;
          e.model          = cases[next_case];
          next_case++;
        end else begin
          c            = gen_any(first);
          e.from_model = 0;
        end
        e.cmd     = c;
        e.first   = first;
        e.verdict = check(c, first);
        if (!e.directed) count_fp(c, e.verdict);
        expected.push_back(e);
        in_valid <= 1'b1;
        in_cmd   <= c;
        in_first <= first;
        in_meta  <= META_W'(sent + expected.size());
      end
    end
    in_valid <= 1'b0;
  end

  always @(posedge clk) begin
    out_ready <= chance(75);
  end

  // ==========================================================================
  // Checking
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      expect_t e;
      int      op;
      bit      probed;
      if (expected.size() == 0) begin
        fail("output without input");
      end else begin
        e  = expected.pop_front();
        op = int'(e.cmd[7:0]);
        if (op > 8) op = 0;
        if (out_cmd !== e.cmd) fail("command changed in the pipeline");

        // Probe runs: the model's cases are written out for the probe's own
        // comparison, and only the random mix and the pipeline are checked here
        probed = verdict_fd != 0 && e.from_model;
        if (probed) begin
          $fdisplay(verdict_fd, "%0d %0b %0b %09h %09h %0b", e.model.model_index, out_malformed,
                    out_unsupported, out_rd, out_wr, e.verdict.malformed);
          verdicts_written++;
          model_checked++;
          directed_checked++;
        end else if (e.directed) begin
          if (e.verdict.malformed != e.want_malformed) begin
            fail($sformatf("%s: reference malformed %0b expected %0b", e.name,
                           e.verdict.malformed, e.want_malformed));
          end
          if (out_malformed !== e.want_malformed) begin
            fail($sformatf("%s: malformed %0b expected %0b", e.name, out_malformed,
                           e.want_malformed));
          end
          if (e.from_model) begin
            if (out_unsupported !== e.model.unsupported) begin
              fail($sformatf("%s: unsupported %0b expected %0b", e.name, out_unsupported,
                             e.model.unsupported));
            end
            if (!e.want_malformed && (out_rd !== e.model.rd || out_wr !== e.model.wr)) begin
              fail($sformatf("%s: regions rd %h wr %h expected rd %h wr %h", e.name, out_rd,
                             out_wr, e.model.rd, e.model.wr));
            end
            model_checked++;
          end
          directed_checked++;
        end
        if (out_first !== e.first) fail("first flag changed");
        if (probed) begin
          // judged by the probe
        end else if (out_malformed !== e.verdict.malformed) begin
          fail($sformatf(
               "op %0d malformed %0b expected %0b cmd %h",
               op,
               out_malformed,
               e.verdict.malformed,
               e.cmd
               ));
        end else if (out_unsupported !== e.verdict.unsupported) begin
          fail($sformatf(
               "op %0d unsupported %0b expected %0b cmd %h",
               op,
               out_unsupported,
               e.verdict.unsupported,
               e.cmd
               ));
        end else if (!e.verdict.malformed &&
                     (out_rd !== e.verdict.rd || out_wr !== e.verdict.wr)) begin
          fail($sformatf(
               "op %0d regions rd %h wr %h expected rd %h wr %h cmd %h",
               op,
               out_rd,
               out_wr,
               e.verdict.rd,
               e.verdict.wr,
               e.cmd
               ));
        end
        if (!e.directed) begin
          if (e.verdict.malformed) count_bad[op]++;
          else if (e.verdict.unsupported) count_unsup[op]++;
          else count_good[op]++;
          checked++;
        end
      end
    end
  end

  // ==========================================================================
  // End of test
  // ==========================================================================
  initial begin
    int unsigned cycles;
    cycles = 0;
    wait (rst_n);
    while (checked < NUM_CMDS && cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= WATCHDOG) fail("watchdog: decoder stopped");
    // Every class must have been seen well formed and malformed
    for (int op = 0; op <= 8; op++) begin
      $display("op %0d: accepted %0d unsupported %0d malformed %0d", op, count_good[op],
               count_unsup[op], count_bad[op]);
      if (count_bad[op] == 0) fail($sformatf("op %0d never malformed", op));
      if (op != 0 && count_good[op] + count_unsup[op] == 0) begin
        fail($sformatf("op %0d never well formed", op));
      end
    end
    if (count_good[2] == 0 || count_good[3] == 0) fail("no accepted DMA or TMATMUL");
    if (directed_checked != cases.size()) begin
      fail($sformatf("%0d of %0d directed cases checked", directed_checked, cases.size()));
    end
    // Every floating-point field legal, and every new check decisive
    for (int f = 0; f < NUM_FP_FIELDS; f++) begin
      fp_field_e field;
      bit        can_fail;
      field    = fp_field_e'(f);
      can_fail = !(field inside {FP_MM_OPERAND, FP_MM_OUT, FP_POST_OUT});
      $display("%s: legal %0d decisive %0d", field.name(), fp_legal[f], fp_decisive[f]);
      if (fp_legal[f] == 0) fail($sformatf("%s never legal", field.name()));
      if (can_fail && fp_decisive[f] == 0) begin
        fail($sformatf("%s never decided a malformed command", field.name()));
      end
    end
    if (verdict_fd != 0) begin
      $fclose(verdict_fd);
      $display("tb_cmd_decode: %0d decoder verdicts written to %s", verdicts_written, verdict_path);
    end
    if (errors == 0) begin
      $display("PASS tb_cmd_decode: %0d directed (%0d from the model) and %0d random %s",
               directed_checked, model_checked, checked, "commands checked");
      $finish;
    end else begin
      $display("FAIL tb_cmd_decode: %0d errors", errors);
      $fatal(1, "tb_cmd_decode failed");
    end
  end

endmodule
