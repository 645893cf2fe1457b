module gb_viterbi #(
    parameter NCH = 2
) (
    input wire clk,
    input wire rst_n,
    input wire [NCH-1:0] reg_commit_apply,
    input wire [NCH-1:0] seq_abort,
    input wire [NCH-1:0] sym_valid,
    input wire [NCH*3-1:0] sym_soft,
    input wire fsy_bit_ready,
    output wire vit_bit_valid,
    output wire [0:0] vit_bit_chan,
    output wire vit_bit,
    output wire [NCH-1:0] vit_node_lock,
    output wire [NCH-1:0] vit_abort_ack
);
endmodule
