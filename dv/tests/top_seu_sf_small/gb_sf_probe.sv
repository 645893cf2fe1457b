// Symbol sync probe of the active SF tests: commits, boundaries and clamped symbol lengths
package gb_sf_probe_pkg;
  longint unsigned probe_cycle = 0;
  longint unsigned apply_cycle[$];
  int apply_sf[$];
  int sf_now = -1;
  longint unsigned zero_sf_cycles = 0;
  longint unsigned boundaries = 0;
  int longest_run = 0;
  int run_faults = 0;
  int run_bound = 13;
endpackage

// While the active SF reads 0, no more than run_bound chips may pass without
// a boundary, counted from the first cycle that shows the 0.
module gb_sf_probe (
    input logic clk,
    input logic rst_n,
    input logic reg_commit_apply,
    input logic [14:0] reg_sf,
    input logic [2:0] seq_state,
    input logic trk_desp_valid,
    input logic sym_boundary
);
  import gb_sf_probe_pkg::*;

  int chips = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      sf_now = int'(reg_sf);
      if (reg_commit_apply === 1'b1) begin
        apply_cycle.push_back(probe_cycle);
        apply_sf.push_back(int'(reg_sf));
      end
      if (sym_boundary === 1'b1) boundaries++;
      if (reg_sf != 0 || seq_state != 3'd5 || sym_boundary === 1'b1) begin
        chips = 0;
      end else begin
        zero_sf_cycles++;
        if (trk_desp_valid === 1'b1) chips++;
        if (chips > longest_run) longest_run = chips;
        if (chips == run_bound + 1) begin
          run_faults++;
          $error("SF probe: %0d chips without a boundary while the active SF is 0, cycle %0d", chips, probe_cycle);
        end
      end
    end
  end
endmodule

bind gb_symsync gb_sf_probe u_sf_probe (
    .clk(clk),
    .rst_n(rst_n),
    .reg_commit_apply(reg_commit_apply),
    .reg_sf(reg_sf),
    .seq_state(seq_state),
    .trk_desp_valid(trk_desp_valid),
    .sym_boundary(sym_boundary)
);
