// Instrument and global token buckets

module tmq_decision_tokens
  import tmq_pkg::*;
  import tmq_decision_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned AW = $clog2(CFG.instruments)
) (
    input logic              clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic              rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic              init_active_i,
    input logic [INIT_W-1:0] init_index_i,

    input logic               read_i,
    input logic [INSTR_W-1:0] read_instrument_i,

    input logic               lookup_valid_i,
    input logic [INSTR_W-1:0] lookup_instrument_i,
    input logic [        7:0] lookup_depth_i,
    input logic [        4:0] lookup_shift_i,

    input  logic [1:0] taken_i,
    output logic [1:0] available_o,

    input  logic [15:0] global_depth_i,
    input  logic [ 8:0] global_rate_i,
    input  logic [ 1:0] global_taken_i,
    output logic [ 1:0] global_available_o
);

  localparam int unsigned CALC_W = TIME_W + 3;
  localparam int unsigned OPTIONS = 4;
  localparam int unsigned OPTION_RAM = 3;
  localparam int unsigned LEVEL_W = 24;

  typedef logic [TIME_W-1:0] time_t;
  typedef logic signed [CALC_W-1:0] calc_t;

  // One candidate bucket state at lookup
  typedef struct packed {
    time_t full_time;
    logic  full;
    logic  first;
    logic  second;
  } option_t;

  time_t                 now_q;
  time_t                 now_next_q;

  // Resolution register, one update
  logic                  resolve_valid_q;
  logic    [INSTR_W-1:0] resolve_instrument_q;
  logic    [        4:0] resolve_shift_q;
  logic                  resolve_previous_q;
  logic                  resolve_unlimited_q;
  option_t [OPTIONS-1:0] resolve_option_q;
  logic    [        1:0] previous_taken_q;

  // Last write, for the lookup one cycle later
  logic                  write_valid_q;
  logic    [INSTR_W-1:0] write_instrument_q;
  time_t                 write_time_q;

  // The RAM takes each write a cycle after its resolution, to keep the take off the macro
  // pins, so the lookup also forwards the write before that.
  logic                  older_valid_q;
  time_t                 older_time_q;

  // Instrument compares made at the read, one cycle ahead of their use
  logic                  same_lookup_q;
  logic                  same_resolve_q;
  logic                  same_write_q;

  time_t                 ram_data;
  logic                  ram_we;
  logic    [     AW-1:0] ram_waddr;
  time_t                 ram_wdata;

  option_t               chosen;
  time_t                 base_time;
  time_t                 write_time;
  time_t                 write_step;
  option_t [OPTIONS-1:0] lookup_option;
  logic                  lookup_previous;
  time_t                 ram_time;

  logic    [LEVEL_W-1:0] level_q;
  logic    [       15:0] global_depth_q;
  logic    [LEVEL_W-1:0] level_limit;
  logic    [  LEVEL_W:0] level_refill;
  logic    [LEVEL_W-1:0] level_capped;

  // Count cycles
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q      <= '0;
      now_next_q <= TIME_W'(1);
    end else begin
      now_q      <= now_next_q;
      now_next_q <= now_next_q + TIME_W'(1);
    end
  end

  // Bucket RAM, written only by the resolution
  tmq_ram_1r1w #(
      .DEPTH(CFG.instruments),
      .WIDTH(TIME_W)
  ) u_bucket_ram (
      .clk    (clk),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (read_i),
      .raddr_i(AW'(read_instrument_i)),
      .rdata_o(ram_data)
  );

  // Select the option of this resolution by the previous update's take
  always_comb begin
    if (resolve_previous_q) begin
      chosen = resolve_option_q[previous_taken_q];
    end else begin
      chosen = resolve_option_q[OPTION_RAM];
    end
    base_time  = chosen.full ? now_q : chosen.full_time;
    write_step = resolve_unlimited_q ? '0 : (TIME_W'(1) << resolve_shift_q);

    // Both sums are ready before the take is known, which only selects
    unique case (taken_i)
      2'd1: write_time = base_time + write_step;
      2'd2: write_time = base_time + (write_step << 1);
      default: write_time = base_time;
    endcase
  end

  assign available_o = {chosen.second, chosen.first};

  // Share the write port between the sweep and the resolution
  always_comb begin
    if (init_active_i) begin
      ram_we    = !init_index_i[INSTR_W];
      ram_waddr = AW'(init_index_i);
      ram_wdata = '0;
    end else begin
      ram_we    = write_valid_q;
      ram_waddr = AW'(write_instrument_q);
      ram_wdata = write_time_q;
    end
  end

  // Compare one candidate full time with the budget of the next takes. Each test is one
  // sum of four operands, so one carry chain.
  function automatic option_t evaluate(input time_t full_time, input time_t step, input time_t now,
                                       input logic [7:0] depth, input logic [4:0] shift);
    option_t result;
    calc_t   first_limit;
    calc_t   second_limit;

    first_limit = (depth >= 8'd1) ? (calc_t'(8'(depth - 8'd1)) << shift) : '0;
    second_limit = (depth >= 8'd2) ? (calc_t'(8'(depth - 8'd2)) << shift) : '0;

    result.full_time = full_time + step;
    result.full = calc_t'(full_time) + calc_t'(step) - calc_t'(now) <= 0;
    result.first = (depth == '0)
                || (depth >= 8'd1
                    && calc_t'(full_time) + calc_t'(step) - calc_t'(now) - first_limit <= 0);
    result.second = (depth == '0)
                 || (depth >= 8'd2
                     && calc_t'(full_time) + calc_t'(step) - calc_t'(now) - second_limit <= 0);
    return result;
  endfunction

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      same_lookup_q  <= 1'b0;
      same_resolve_q <= 1'b0;
      same_write_q   <= 1'b0;
    end else begin
      same_lookup_q  <= read_instrument_i == lookup_instrument_i;
      same_resolve_q <= read_instrument_i == resolve_instrument_q;
      same_write_q   <= read_instrument_i == write_instrument_q;
    end
  end

  // Look up the RAM, the last two writes, or the update now resolving
  always_comb begin
    if (write_valid_q && same_resolve_q) begin
      ram_time = write_time_q;
    end else if (older_valid_q && same_write_q) begin
      ram_time = older_time_q;
    end else begin
      ram_time = ram_data;
    end
    lookup_previous = resolve_valid_q && same_lookup_q;
    for (int unsigned option = 0; option < OPTION_RAM; option++) begin
      lookup_option[option] = evaluate(base_time, TIME_W'(option) << resolve_shift_q, now_next_q,
                                       lookup_depth_i, lookup_shift_i);
    end
    lookup_option[OPTION_RAM] = evaluate(ram_time, '0, now_next_q, lookup_depth_i, lookup_shift_i);
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      resolve_valid_q      <= 1'b0;
      resolve_instrument_q <= '0;
      resolve_shift_q      <= '0;
      resolve_previous_q   <= 1'b0;
      resolve_unlimited_q  <= 1'b0;
      resolve_option_q     <= '0;
      previous_taken_q     <= '0;
      write_valid_q        <= 1'b0;
      write_instrument_q   <= '0;
      write_time_q         <= '0;
      older_valid_q        <= 1'b0;
      older_time_q         <= '0;
    end else begin
      resolve_valid_q      <= lookup_valid_i;
      resolve_instrument_q <= lookup_instrument_i;
      resolve_shift_q      <= lookup_shift_i;
      resolve_previous_q   <= lookup_previous;
      resolve_unlimited_q  <= lookup_depth_i == '0;
      resolve_option_q     <= lookup_option;
      previous_taken_q     <= taken_i;
      write_valid_q        <= resolve_valid_q;
      write_instrument_q   <= resolve_instrument_q;
      write_time_q         <= write_time;
      older_valid_q        <= write_valid_q;
      older_time_q         <= write_time_q;
    end
  end

  // Refill the global bucket in 1/256 tokens, and reload it when the depth changes
  assign level_limit = LEVEL_W'({global_depth_i, 8'd0});
  assign level_refill = {1'b0, level_q} + (LEVEL_W + 1)'(global_rate_i);
  assign level_capped = (level_refill > {1'b0, level_limit}) ? level_limit : level_refill[LEVEL_W-1:0];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q        <= '0;
      global_depth_q <= '0;
    end else begin
      global_depth_q <= global_depth_i;
      if (global_depth_i != global_depth_q) begin
        level_q <= level_limit;
      end else if (global_depth_i == '0) begin
        level_q <= '0;
      end else begin
        level_q <= level_capped - (LEVEL_W'(global_taken_i) << 8);
      end
    end
  end

  assign global_available_o[0] = (global_depth_i == '0) || (level_q >= LEVEL_W'(256));
  assign global_available_o[1] = (global_depth_i == '0) || (level_q >= LEVEL_W'(512));

  // Check that takes stay within what was available
  assert property (@(posedge clk) disable iff (!rst_ni) (taken_i >= 2'd1) |-> available_o[0])
  else $error("tmq_decision_tokens: instrument token taken while the bucket was empty");

  assert property (@(posedge clk) disable iff (!rst_ni) (taken_i == 2'd2) |-> available_o[1])
  else $error("tmq_decision_tokens: second instrument token taken without budget");

  assert property (@(posedge clk) disable iff (!rst_ni)
    (global_taken_i >= 2'd1) |-> global_available_o[0] && (global_taken_i <= 2'd1 || global_available_o[1]))
  else $error("tmq_decision_tokens: global token taken without budget");

endmodule
