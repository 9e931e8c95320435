// ============================================================================
// gls_ctrl_check.sv  Control outputs known out of reset
// ============================================================================
module gls_ctrl_check #(
  parameter int unsigned WIDTH = 11
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic [WIDTH-1:0] i_ctrl
);

  localparam string NAMES [WIDTH] = '{
    "o_apb_pready", "o_apb_pslverr", "o_axi_awvalid", "o_axi_wvalid", "o_axi_bready",
    "o_axi_arvalid", "o_axi_rready", "o_irq", "o_sync_out_req", "o_sync_in_ack",
    "o_idle_ack"
  };

  longint unsigned cycle = 0;
  bit              released = 1'b0;
  int unsigned     unknown_cycles = 0;

  initial begin
    #1;
    $display("NOTE gls: control outputs before the first clock edge %b", i_ctrl);
  end

  // Every clock edge with the reset input high is checked, from the first
  // release on, so an output that goes unknown later in the test fails too.
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (i_rst_n === 1'b1) begin
      if (!released) begin
        released <= 1'b1;
        $display("NOTE gls: reset released at cycle %0d, control outputs %b", cycle, i_ctrl);
      end
      if ($isunknown(i_ctrl)) begin
        unknown_cycles <= unknown_cycles + 1;
        for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
          if ($isunknown(i_ctrl[WIDTH-1-bit_index])) begin
            $error("gls: %s unknown at cycle %0d out of reset", NAMES[bit_index], cycle);
          end
        end
      end
    end
  end

  final begin
    if (released && unknown_cycles == 0) begin
      $display("KNOWN gls: control outputs known on every cycle out of reset");
    end else if (!released) begin
      $display("NOTE gls: reset was never released");
    end
  end

endmodule

bind tb_top gls_ctrl_check u_gls_ctrl_check (
  .i_clk   (i_clk),
  .i_rst_n (i_rst_n),
  .i_ctrl  ({o_apb_pready, o_apb_pslverr, o_axi_awvalid, o_axi_wvalid, o_axi_bready,
             o_axi_arvalid, o_axi_rready, o_irq, o_sync_out_req, o_sync_in_ack,
             o_idle_ack})
);
