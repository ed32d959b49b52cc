// Fetch queue and guest D1 as the core connects them, for mutant proofs
// whose change only the queue can mask. The D1 controls and the native
// decoder's consume are left free, so a proof here holds for every value
// that the rest of the core can give them.
module lod_gdec_queue_loop
  import lod_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        flush,
  input  logic                        push,
  input  fetch_block_t                push_block,
  input  fetch_consume_t              ndec_consume,
  input  logic                        align_enable,
  input  logic                        align_two,
  input  logic                        align_drained,
  input  logic                        head_done,
  output fetch_block_t [1:0]          window,
  output logic [3:0]                  count,
  output logic [1:0]                  item_valid,
  output logic [1:0]                  item_fault,
  output logic [1:0]                  item_refetch,
  output logic [1:0][31:0]            item_raw,
  output logic [1:0][31:0]            item_inst,
  output logic [1:0][XLEN-1:0]        item_pc,
  output logic [1:0][XLEN-1:0]        item_pc_next,
  output excp_t [1:0]                 item_excp,
  output logic [1:0]                  item_marked,
  output prediction_t [1:0]           item_pred,
  output logic                        head_done_next,
  output logic                        align_halt
);

  fetch_consume_t gdec_consume;
  fetch_consume_t consume;

  // Consume select, as in fetch
  assign consume = window[0].native ? ndec_consume : gdec_consume;

  lod_fetch_queue #(
    .DEPTH(8)
  ) u_queue (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .push       (push),
    .push_block (push_block),
    .consume    (consume),
    .window     (window),
    .count      (count)
  );

  lod_gdec_align u_align (
    .fetch_dec_window (window),
    .align_enable     (align_enable),
    .align_two        (align_two),
    .align_drained    (align_drained),
    .head_done        (head_done),
    .item_valid       (item_valid),
    .item_fault       (item_fault),
    .item_refetch     (item_refetch),
    .item_raw         (item_raw),
    .item_inst        (item_inst),
    .item_pc          (item_pc),
    .item_pc_next     (item_pc_next),
    .item_excp        (item_excp),
    .item_marked      (item_marked),
    .item_pred        (item_pred),
    .head_done_next   (head_done_next),
    .align_halt       (align_halt),
    .align_consume    (gdec_consume)
  );

endmodule
