// Fetch queue of 32-byte blocks; the two oldest form the decode window
module lod_fetch_queue
  import lod_pkg::*;
#(
  parameter int unsigned DEPTH = 8,
  localparam int unsigned PTR_W = $clog2(DEPTH),
  localparam int unsigned COUNT_W = PTR_W + 1
) (
  input  logic                        clk,
  input  logic                        rst_n,

  input  logic                        flush,
  input  logic                        push,
  input  fetch_block_t                push_block,

  input  fetch_consume_t              consume,

  output fetch_block_t [1:0]          window,
  output logic [COUNT_W-1:0]          count
);

  fetch_block_t [DEPTH-1:0]                 block_q;
  logic [DEPTH-1:0][FETCH_OFFSET_W-1:0]     start_q;
  logic [PTR_W-1:0]                         head_q;
  logic [PTR_W-1:0]                         tail_q;
  logic [COUNT_W-1:0]                       count_q;

  logic [PTR_W-1:0]                         second;
  logic [1:0]                               pop;

  assign count = count_q;
  assign second = head_q + 1'b1;

  // Decode window
  always_comb begin
    window[0] = block_q[head_q];
    window[0].valid = count_q != '0;
    window[0].start = start_q[head_q];
    window[1] = block_q[second];
    window[1].valid = count_q > COUNT_W'(1);
    window[1].start = start_q[second];
  end

  // Never pop more than is there
  always_comb begin
    pop = '0;
    if (consume.valid && count_q != '0) begin
      pop = consume.pop;
      if (consume.pop == 2'd3 || (consume.pop == 2'd2 && count_q == COUNT_W'(1))) begin
        pop = (count_q == COUNT_W'(1)) ? 2'd1 : 2'd2;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
    end else if (flush) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
    end else begin
      head_q <= head_q + PTR_W'(pop);
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Block payload, reset so that an empty window shows no unknown data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_q <= '0;
    end else if (push && !flush) begin
      block_q[tail_q] <= push_block;
    end
  end

  // The new start applies only to a block the decoder could see
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
    end else if (!flush) begin
      if (consume.valid && count_q != '0) begin
        if (pop == 2'd0) begin
          start_q[head_q] <= consume.start;
        end else if (pop == 2'd1 && count_q > COUNT_W'(1)) begin
          start_q[second] <= consume.start;
        end
      end
      if (push) begin
        start_q[tail_q] <= push_block.start;
      end
    end
  end

endmodule
