// Skid buffer

module tmq_skid #(
    parameter type data_t = logic
) (
    input logic clk,
    input logic rst_ni,

    input  logic  valid_i,
    output logic  ready_o,
    input  data_t data_i,

    output logic  valid_o,
    input  logic  ready_i,
    output data_t data_o
);

  logic  main_valid;
  logic  spare_valid;
  data_t main_data;
  data_t spare_data;

  logic  push;
  logic  pop;

  assign push = valid_i && ready_o;
  assign pop = valid_o && ready_i;

  // Ready comes from a register, so the upstream sees no path from ready_i
  assign ready_o = !spare_valid;
  assign valid_o = main_valid;
  assign data_o = main_data;

  // Track occupancy
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid  <= 1'b0;
      spare_valid <= 1'b0;
    end else begin
      if (!main_valid || pop) begin
        main_valid  <= push || spare_valid;
        spare_valid <= 1'b0;
      end else if (push) begin
        spare_valid <= 1'b1;
      end
    end
  end

  // Move data
  always_ff @(posedge clk) begin
    if (!main_valid || pop) begin
      main_data <= spare_valid ? spare_data : data_i;
    end
    if (push && main_valid && !pop) begin
      spare_data <= data_i;
    end
  end

  // Input held until taken
  assert property (@(posedge clk) disable iff (!rst_ni) valid_i && !ready_o |=> valid_i && $stable(
      data_i
  ))
  else $error("tmq_skid: input dropped or changed before ready");

  // Output held until taken
  assert property (@(posedge clk) disable iff (!rst_ni) valid_o && !ready_i |=> valid_o && $stable(
      data_o
  ))
  else $error("tmq_skid: output dropped or changed before ready");

  // Spare entry only with a full main entry
  assert property (@(posedge clk) disable iff (!rst_ni) spare_valid |-> main_valid)
  else $error("tmq_skid: spare entry without main entry");

endmodule
