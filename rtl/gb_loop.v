module gb_loop #(
    parameter NCH = 2
) (
    input wire clk,
    input wire rst_n,
    input wire [NCH*32-1:0] reg_loop0,
    input wire [NCH*32-1:0] reg_loop1,
    input wire [NCH*32-1:0] reg_loop2,
    input wire [NCH*3-1:0] seq_state,
    input wire [NCH-1:0] seq_abort,
    input wire [NCH*32-1:0] ddc_doppler_fcw,
    input wire [NCH-1:0] trk_dump_valid,
    input wire [NCH*24-1:0] trk_early_i,
    input wire [NCH*24-1:0] trk_early_q,
    input wire [NCH*24-1:0] trk_prompt_i,
    input wire [NCH*24-1:0] trk_prompt_q,
    input wire [NCH*24-1:0] trk_late_i,
    input wire [NCH*24-1:0] trk_late_q,
    output wire [NCH-1:0] loop_dop_wr_valid,
    output wire [NCH*32-1:0] loop_dop_word,
    output wire [NCH-1:0] loop_code_valid,
    output wire [NCH*32-1:0] loop_code_offset,
    output wire [NCH-1:0] loop_code_lock,
    output wire [NCH-1:0] loop_carr_lock,
    output wire [NCH-1:0] loop_abort_ack
);
endmodule
