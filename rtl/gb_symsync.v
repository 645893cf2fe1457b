module gb_symsync (
    input wire clk,
    input wire rst_n,
    input wire reg_srst,
    input wire reg_commit_apply,
    input wire [14:0] reg_sf,
    input wire [2:0] seq_state,
    input wire trk_desp_valid,
    input wire [4:0] trk_desp_i,
    input wire [4:0] trk_desp_q,
    output wire sym_boundary,
    output wire sym_valid,
    output wire [2:0] sym_soft,
    output wire sym_lock
);
endmodule
