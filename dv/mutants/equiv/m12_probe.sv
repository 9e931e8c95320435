// ============================================================================
// m12_probe.sv  End-of-job flag as seen while a job runs
// ============================================================================
// Bound into cpr_cmd_issue by M12.sby. The proof script makes the kept wire a
// port, so that the miter compares it between the two designs.
module m12_probe (
  input logic active,
  input logic ending
);

  (* keep *) logic seen;

  assign seen = active & ending;

endmodule

bind cpr_cmd_issue m12_probe u_m12_probe (.active(job_active_r), .ending(job_ending_r));
