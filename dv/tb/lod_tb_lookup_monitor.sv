// Lookup refill monitor, bound into lod_fetch_refill: counts what happened to
// the misses and the flushes that met a full queue or reads in flight
module lod_tb_lookup_monitor #(
  parameter int unsigned SLOTS     = 8,
  parameter int unsigned POINTER_W = 4
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 miss_valid_q,
  input  logic                 duplicate,
  input  logic                 full,
  input  logic                 flush,
  input  logic                 queue_push,
  input  logic                 install_done,
  input  logic                 install_steal,
  input  logic [POINTER_W-1:0] queue_count,
  input  logic [POINTER_W-1:0] send_q,
  input  logic [POINTER_W-1:0] receive_q
);

  int unsigned queued;
  int unsigned duplicates;
  int unsigned dropped_full;
  int unsigned installed;
  int unsigned steals;
  int unsigned flushes;
  int unsigned flushes_full;
  int unsigned flushes_in_flight;

  always @(posedge clk) begin
    if (rst_n) begin
      queued += queue_push ? 1 : 0;
      duplicates += miss_valid_q && !flush && duplicate ? 1 : 0;
      dropped_full += miss_valid_q && !flush && !duplicate && full ? 1 : 0;
      installed += install_done ? 1 : 0;
      steals += install_steal ? 1 : 0;
      if (flush) begin
        flushes++;
        flushes_full += queue_count == POINTER_W'(SLOTS) ? 1 : 0;
        flushes_in_flight += send_q != receive_q ? 1 : 0;
      end
    end
  end

  final begin
    $display("lookup: %0d misses queued, %0d duplicates and %0d with the queue full dropped, %0d installed, %0d held F1 cycles",
             queued, duplicates, dropped_full, installed, steals);
    $display("lookup: %0d flushes, %0d with the queue full, %0d with reads in flight", flushes,
             flushes_full, flushes_in_flight);
  end

endmodule

bind lod_fetch_refill lod_tb_lookup_monitor #(
  .SLOTS    (SLOTS),
  .POINTER_W(POINTER_W)
) u_lookup_monitor (
  .clk          (clk),
  .rst_n        (rst_n),
  .miss_valid_q (miss_valid_q),
  .duplicate    (duplicate),
  .full         (full),
  .flush        (flush),
  .queue_push   (queue_push),
  .install_done (install_done),
  .install_steal(install_steal),
  .queue_count  (queue_count),
  .send_q       (send_q),
  .receive_q    (receive_q)
);
