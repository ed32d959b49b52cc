// Formal harness of the skid buffer at a narrow payload
module lod_biu_skid_formal #(
  parameter int unsigned WIDTH = 4
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              enable,
  input  logic              in_valid,
  input  logic [WIDTH-1:0]  in_data,
  input  logic              out_ready
);

  logic              in_ready;
  logic              out_valid;
  logic [WIDTH-1:0]  out_data;

  lod_biu_skid #(
    .WIDTH (WIDTH)
  ) dut (
    .clk       (clk),
    .rst_n     (rst_n),
    .enable    (enable),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_data   (in_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data)
  );

  // Start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // Reference queue of what went in and has not come out
  logic [1:0]        model_count_q;
  logic [WIDTH-1:0]  model_head_q;
  logic [WIDTH-1:0]  model_tail_q;
  logic              push;
  logic              pop;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_q + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    case ({push, pop})
      2'b10: begin
        if (model_count_q == 2'd0) model_head_q <= in_data;
        else model_tail_q <= in_data;
      end
      2'b01: model_head_q <= model_tail_q;
      2'b11: begin
        if (model_count_q == 2'd1) model_head_q <= in_data;
        else begin
          model_head_q <= model_tail_q;
          model_tail_q <= in_data;
        end
      end
      default: ;
    endcase
  end

  // Previous cycle
  logic              was_running_q = 1'b0;
  logic              was_stalled_q;
  logic [WIDTH-1:0]  last_out_data_q;

  always_ff @(posedge clk) begin
    was_running_q <= rst_n;
    was_stalled_q <= out_valid && !out_ready;
    last_out_data_q <= out_data;
  end

  always_comb begin
    if (rst_n) begin
      // Nothing lost or duplicated, order kept
      skid_occupancy: assert (model_count_q <= 2'd2 && out_valid == (model_count_q != 2'd0));
      skid_order: assert (!out_valid || out_data == model_head_q);
      skid_full_stall: assert (!(model_count_q == 2'd2 && in_ready));
    end
  end

  // The proof turns the asynchronous reset into a synchronous one, so the
  // outputs are checked from the second cycle of reset.
  always_ff @(posedge clk) begin
    if (!rst_n && !was_running_q && !first_q) begin
      skid_reset_quiet: assert (!out_valid && in_ready == enable);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && was_running_q && was_stalled_q) begin
      skid_valid_held: assert (out_valid);
      skid_payload_stable: assert (out_data == last_out_data_q);
    end
  end

endmodule
