// Simulation twins of the skid buffer proof
module lod_biu_skid_formal_checker #(
  parameter int unsigned WIDTH = 8
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              enable,
  input  logic              in_valid,
  input  logic              in_ready,
  input  logic [WIDTH-1:0]  in_data,
  input  logic              out_valid,
  input  logic              out_ready,
  input  logic [WIDTH-1:0]  out_data
);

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

  skid_occupancy: assert property (@(posedge clk) disable iff (!rst_n)
    model_count_q <= 2'd2 && out_valid == (model_count_q != 2'd0));
  skid_order: assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> out_data == model_head_q);
  skid_full_stall: assert property (@(posedge clk) disable iff (!rst_n)
    model_count_q == 2'd2 |-> !in_ready);
  skid_valid_held: assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(out_data));
  skid_reset_quiet: assert property (@(posedge clk)
    !rst_n |-> !out_valid && in_ready == enable);

endmodule

bind lod_biu_skid lod_biu_skid_formal_checker #(
  .WIDTH (WIDTH)
) u_skid_formal_checker (.*);
