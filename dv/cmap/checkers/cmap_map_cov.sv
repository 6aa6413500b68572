// =============================================================================
// cmap_map_cov.sv : detector cover of a map threshold in use
// =============================================================================

module cmap_map_cov (
    input logic clk,
    input logic rst_n,
    input logic thr_dec_valid,
    input logic thr_dec_map
);

  // The MAP bit is set in the detector, so this cover sits beside pk_thr
  // rather than in the checkers bound into pk_cmap.
  c_cmap_map_used :
  cover property (@(posedge clk) disable iff (!rst_n) thr_dec_valid && thr_dec_map);

endmodule

bind pk_thr cmap_map_cov u_cmap_map_cov (.*);
