// Position load and read-back commands

module tmq_config_position
  import tmq_pkg::*;
#(
    // Taken for uniformity with the other unit modules, no size here depends on it
    // verilator lint_off UNUSEDPARAM
    parameter cfg_t CFG = CFG_DEFAULT
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                      clk,
    input  logic                      rst_ni,
    input  logic                      load_i,
    input  logic                      read_i,
    input  logic        [INSTR_W-1:0] instrument_i,
    input  logic                      value_write_i,
    input  logic signed [  QTY_W-1:0] value_i,
    output logic                      busy_o,
    output logic signed [  QTY_W-1:0] value_o,
    output logic                      valid_o,
    output logic                      pos_cmd_valid_o,
    output pos_cmd_t                  pos_cmd_o,
    input  logic                      pos_read_valid_i,
    input  logic signed [  QTY_W-1:0] pos_read_value_i
);

  localparam int unsigned LOAD_CYCLES = 4;
  localparam int unsigned RESULT_CYCLES = 4;
  localparam int unsigned LOAD_COUNT_W = $clog2(LOAD_CYCLES + 1);

  logic                           cmd_valid_q;
  pos_cmd_t                       cmd_q;
  logic                           read_pending_q;
  logic        [LOAD_COUNT_W-1:0] load_count_q;
  logic signed [       QTY_W-1:0] value_q;
  logic                           valid_q;

  // Issue the command pulse and track the busy time
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q    <= 1'b0;
      cmd_q          <= '0;
      read_pending_q <= 1'b0;
      load_count_q   <= '0;
      value_q        <= '0;
      valid_q        <= 1'b0;
    end else begin
      cmd_valid_q <= load_i || read_i;
      if (load_i || read_i) begin
        cmd_q.load       <= load_i;
        cmd_q.read       <= read_i;
        cmd_q.instrument <= instrument_i;
        cmd_q.value      <= value_q;
        read_pending_q   <= read_i;
        valid_q          <= 1'b0;
      end

      if (load_i) begin
        load_count_q <= LOAD_COUNT_W'(LOAD_CYCLES);
      end else if (load_count_q != '0) begin
        load_count_q <= load_count_q - 1'b1;
      end

      // The read-back result wins over a register write in the same cycle
      if (pos_read_valid_i && read_pending_q) begin
        value_q        <= pos_read_value_i;
        valid_q        <= 1'b1;
        read_pending_q <= 1'b0;
      end else if (value_write_i) begin
        value_q <= value_i;
      end
    end
  end

  assign busy_o = read_pending_q || load_count_q != '0;
  assign value_o = value_q;
  assign valid_o = valid_q;
  assign pos_cmd_valid_o = cmd_valid_q;
  assign pos_cmd_o = cmd_q;

  // Command contract with the inventory
  assert property (@(posedge clk) disable iff (!rst_ni) (load_i || read_i) |-> !busy_o)
  else $error("tmq_config_position: command while busy");

  assert property (@(posedge clk) disable iff (!rst_ni) !(load_i && read_i))
  else $error("tmq_config_position: load and read together");

  assert property (@(posedge clk) disable iff (!rst_ni) pos_cmd_valid_o |=> !pos_cmd_valid_o)
  else $error("tmq_config_position: command longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_ni)
    pos_cmd_valid_o |-> pos_cmd_o.load != pos_cmd_o.read)
  else $error("tmq_config_position: command is neither load nor read");

  assert property (@(posedge clk) disable iff (!rst_ni) pos_read_valid_i |-> read_pending_q)
  else $error("tmq_config_position: result without a read");

  assert property (@(posedge clk) disable iff (!rst_ni)
    pos_cmd_valid_o && pos_cmd_o.read |-> ##[0:RESULT_CYCLES] pos_read_valid_i)
  else $error("tmq_config_position: result later than 4 cycles");

endmodule
