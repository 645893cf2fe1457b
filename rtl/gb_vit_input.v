// Symbol FIFO and pair assembly of one decoder channel
module gb_vit_input (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       vit_restart,
    input  wire       vit_hold,
    input  wire       sym_valid,
    input  wire [2:0] sym_soft,
    input  wire       vit_pair_take,
    input  wire       vit_slip,
    output wire       vit_pair_valid,
    output wire [2:0] vit_pair_first,
    output wire [2:0] vit_pair_second,
    output wire       vit_fifo_full,
    output wire       vit_input_illegal
);

  // shared header, most names unused
  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam DEPTH = 4;
  localparam ADDR_W = 2;
  localparam PTR_W = 3;
  localparam COUNT_W = 3;

  reg     [GB_SOFT_W-1:0] fifo_data   [0:DEPTH-1];
  reg     [    PTR_W-1:0] fifo_wr_ptr;
  reg     [    PTR_W-1:0] fifo_rd_ptr;
  reg     [  COUNT_W-1:0] fifo_count;
  reg                     half_valid;
  reg     [GB_SOFT_W-1:0] half_soft;
  reg                     pair_valid;
  reg     [GB_SOFT_W-1:0] pair_first;
  reg     [GB_SOFT_W-1:0] pair_second;
  reg                     drop_next;

  wire                    fifo_push;
  wire                    fifo_pop;
  wire    [GB_SOFT_W-1:0] fifo_head;
  integer                 index;

  assign fifo_push = sym_valid && !vit_hold && !vit_restart;
  assign fifo_pop  = (fifo_count != {COUNT_W{1'b0}}) && !pair_valid && !vit_slip && !vit_restart;
  assign fifo_head = fifo_data[fifo_rd_ptr[ADDR_W-1:0]];

  // symbol FIFO
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {PTR_W{1'b0}};
      fifo_rd_ptr <= {PTR_W{1'b0}};
      fifo_count  <= {COUNT_W{1'b0}};
      for (index = 0; index < DEPTH; index = index + 1) begin
        fifo_data[index] <= {GB_SOFT_W{1'b0}};
      end
    end else if (vit_restart) begin
      fifo_wr_ptr <= {PTR_W{1'b0}};
      fifo_rd_ptr <= {PTR_W{1'b0}};
      fifo_count  <= {COUNT_W{1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_data[fifo_wr_ptr[ADDR_W-1:0]] <= sym_soft;
        fifo_wr_ptr <= fifo_wr_ptr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr <= fifo_rd_ptr + 1'b1;
      end
      if (fifo_push && !fifo_pop) begin
        fifo_count <= fifo_count + 1'b1;
      end else if (!fifo_push && fifo_pop) begin
        fifo_count <= fifo_count - 1'b1;
      end
    end
  end

  // pairing and slips
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid  <= 1'b0;
      half_soft   <= {GB_SOFT_W{1'b0}};
      pair_valid  <= 1'b0;
      pair_first  <= {GB_SOFT_W{1'b0}};
      pair_second <= {GB_SOFT_W{1'b0}};
      drop_next   <= 1'b0;
    end else if (vit_restart) begin
      half_valid <= 1'b0;
      pair_valid <= 1'b0;
      drop_next  <= 1'b0;
    end else if (vit_slip) begin
      // The slipped symbol is the oldest one not yet in a step.
      if (pair_valid) begin
        pair_valid <= 1'b0;
        half_valid <= 1'b1;
        half_soft  <= pair_second;
      end else if (half_valid) begin
        half_valid <= 1'b0;
      end else begin
        drop_next <= 1'b1;
      end
    end else begin
      if (vit_pair_take) begin
        pair_valid <= 1'b0;
      end
      if (fifo_pop) begin
        if (drop_next) begin
          drop_next <= 1'b0;
        end else if (!half_valid) begin
          half_valid <= 1'b1;
          half_soft  <= fifo_head;
        end else begin
          half_valid  <= 1'b0;
          pair_valid  <= 1'b1;
          pair_first  <= half_soft;
          pair_second <= fifo_head;
        end
      end
    end
  end

  assign vit_pair_valid  = pair_valid;
  assign vit_pair_first  = pair_first;
  assign vit_pair_second = pair_second;
  assign vit_fifo_full   = (fifo_count == DEPTH[COUNT_W-1:0]);

  // The pointers carry one bit above the address, so that a full FIFO and an
  // empty one differ in them. The count must then equal the pointer distance
  // in every bit, and any single flip of the count or a pointer is illegal.
  wire [PTR_W-1:0] fifo_span = fifo_wr_ptr - fifo_rd_ptr;
  assign vit_input_illegal = (fifo_count > DEPTH[COUNT_W-1:0]) || (fifo_count != fifo_span);

endmodule
