// Instrument and global token buckets

module tmq_decision_tokens
  import tmq_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned AW = $clog2(CFG.instruments),
    localparam int unsigned TIME_W = CFG.time_bits
) (
    input logic              clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic              rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic              init_active_i,
    input logic [INIT_W-1:0] init_index_i,

    // verilator lint_off UNUSEDSIGNAL
    // Only the instrument and valid of the context and the token fields of the slice are used.
    input ctx_t       early_i,
    input dec_slice_t slice_i,
    // verilator lint_on UNUSEDSIGNAL

    input logic [15:0] global_depth_i,
    input logic [ 8:0] global_rate_i,

    output logic [1:0] available_o,
    input  logic [1:0] taken_i
);

  // Pipeline positions of the update, in stages after the book handshake
  localparam int unsigned STAGE_EARLY = STAGE_BANK;
  localparam int unsigned STAGE_SLICE = STAGE_EARLY + 1;
  localparam int unsigned STAGE_FIRST = STAGE_SLICE + 1;
  localparam int unsigned STAGE_DEFICIT = STAGE_RESOLVE - 5;
  localparam int unsigned STAGE_BOUND = STAGE_RESOLVE - 3;
  localparam int unsigned STAGE_OPTION = STAGE_RESOLVE - 2;

  // A deficit of up to 255 tokens of 2^31 cycles
  localparam int unsigned DEFICIT_W = 8 + 31;
  localparam int unsigned TAKES = 3;
  localparam int unsigned LEVEL_W = 24;

  typedef logic [TIME_W-1:0] time_t;

  // Update between the RAM read and the resolution
  typedef struct packed {
    logic               valid;
    logic [INSTR_W-1:0] instrument;
    logic               adjacent;
    logic [7:0]         depth;
    logic [4:0]         shift;
    time_t              full_time;
  } entry_t;

  // Update at the RAM read
  typedef struct packed {
    logic               valid;
    logic [INSTR_W-1:0] instrument;
    logic               adjacent;
    logic               bypass;
    time_t              bypass_time;
  } head_t;

  // Update in its resolution cycle, with its availability worked out both ways
  typedef struct packed {
    logic                  valid;
    logic [INSTR_W-1:0]    instrument;
    logic                  adjacent;
    time_t                 step;
    time_t                 base;
    logic [1:0]            own;
    logic [TAKES-1:0][1:0] option;
  } resolve_t;

  // Bucket written back by the last resolution
  typedef struct packed {
    logic               valid;
    logic [INSTR_W-1:0] instrument;
    time_t              full_time;
  } write_t;

  time_t                               now_q;
  time_t                               now_next_q;
  time_t                               now_limit_q;

  head_t                               head_q;
  entry_t                              entry_q              [STAGE_FIRST:STAGE_OPTION];
  time_t    [                1:0]      deficit_q;
  time_t    [                1:0]      limit_q;
  time_t                               step_q;
  time_t    [          TAKES-1:0][1:0] bound_q;
  resolve_t                            resolve_q;
  write_t                              write_q;
  logic     [                1:0]      taken_q;

  logic     [CFG.instruments-1:0]      idle_q;
  logic     [CFG.instruments-1:0]      full_q;
  logic                                tick;

  logic                                ram_we;
  logic     [             AW-1:0]      ram_waddr;
  time_t                               ram_wdata;
  time_t                               ram_rdata;

  logic     [             AW-1:0]      option_instrument;
  time_t                               option_time;
  logic                                option_full;
  logic                                option_past;
  logic     [                1:0]      option_within;
  logic     [                1:0]      option_depth;
  logic                                option_unlimited;
  time_t                               option_base;
  resolve_t                            resolve_d;

  time_t                               base;
  time_t                               fresh_time;
  time_t                               step_once;
  time_t                               step_twice;
  time_t                               write_time;
  logic     [                1:0]      instrument_available;

  logic     [        LEVEL_W-1:0]      level_q;
  logic     [               15:0]      global_depth_q;
  logic     [        LEVEL_W-1:0]      level_limit;
  logic     [          LEVEL_W:0]      level_refill;
  logic     [        LEVEL_W-1:0]      level_capped;
  logic     [        LEVEL_W-1:0]      level_next;
  logic     [                1:0]      global_available;

  // Check the sizes the arithmetic relies on
  if (CFG.time_bits < 8 || CFG.time_bits > 64) begin : g_time_bits_check
    $error("tmq_decision_tokens: time_bits must be within 8 to 64");
  end
  if (CFG.instruments < 2 || CFG.instruments > (1 << INSTR_W)) begin : g_instruments_check
    $error("tmq_decision_tokens: instruments must be within 2 to 1024");
  end

  function automatic logic same(input logic valid, input logic [AW-1:0] first,
                                input logic [AW-1:0] second);
    return valid && first == second;
  endfunction

  function automatic time_t step_of(input logic [7:0] depth, input logic [4:0] shift);
    return (depth == '0) ? '0 : TIME_W'(DEFICIT_W'(1) << shift);
  endfunction

  // True when first - second is negative, read as a signed difference of two cycle counts
  function automatic logic earlier(input time_t first, input time_t second);
    time_t difference;
    difference = first - second;
    return difference[TIME_W-1];
  endfunction

  // Count cycles, with copies one and three cycles ahead
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q       <= '0;
      now_next_q  <= TIME_W'(1);
      now_limit_q <= TIME_W'(3);
    end else begin
      now_q       <= now_q + TIME_W'(1);
      now_next_q  <= now_next_q + TIME_W'(1);
      now_limit_q <= now_limit_q + TIME_W'(1);
    end
  end

  // Bucket RAM, written only from the write-back register
  always_comb begin
    if (init_active_i) begin
      ram_we    = !init_index_i[INSTR_W];
      ram_waddr = AW'(init_index_i);
      ram_wdata = '0;
    end else begin
      ram_we    = write_q.valid;
      ram_waddr = AW'(write_q.instrument);
      ram_wdata = write_q.full_time;
    end
  end

  tmq_ram_1r1w #(
      .DEPTH(CFG.instruments),
      .WIDTH(TIME_W)
  ) u_bucket_ram (
      .clk    (clk),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (early_i.valid),
      .raddr_i(AW'(early_i.instrument)),
      .rdata_o(ram_rdata)
  );

  // Read at stage 1, and keep the write that the RAM takes in the same cycle
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else begin
      head_q.valid <= early_i.valid;
      head_q.instrument <= early_i.instrument;
      head_q.adjacent <= early_i.valid && same(
          head_q.valid, AW'(head_q.instrument), AW'(early_i.instrument)
      );
      head_q.bypass <= same(write_q.valid, AW'(write_q.instrument), AW'(early_i.instrument));
      head_q.bypass_time <= write_q.full_time;
    end
  end

  // Carry each update to the resolution, replacing its bucket by every write of its instrument
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = STAGE_FIRST; stage <= STAGE_OPTION; stage++) begin
        entry_q[stage] <= '0;
      end
    end else begin
      entry_q[STAGE_FIRST].valid      <= head_q.valid;
      entry_q[STAGE_FIRST].instrument <= head_q.instrument;
      entry_q[STAGE_FIRST].adjacent   <= head_q.adjacent;
      entry_q[STAGE_FIRST].depth      <= slice_i.token_depth;
      entry_q[STAGE_FIRST].shift      <= slice_i.token_shift;
      if (same(write_q.valid, AW'(write_q.instrument), AW'(head_q.instrument))) begin
        entry_q[STAGE_FIRST].full_time <= write_q.full_time;
      end else if (head_q.bypass) begin
        entry_q[STAGE_FIRST].full_time <= head_q.bypass_time;
      end else begin
        entry_q[STAGE_FIRST].full_time <= ram_rdata;
      end
      for (int stage = STAGE_FIRST; stage < STAGE_OPTION; stage++) begin
        entry_q[stage+1] <= entry_q[stage];
        if (same(write_q.valid, AW'(write_q.instrument), AW'(entry_q[stage].instrument))) begin
          entry_q[stage+1].full_time <= write_q.full_time;
        end
      end
    end
  end

  // Work out the refill bounds T(j) = t + (D - j) * s, and T(j) - k * s for each take k of the
  // update one cycle ahead, over three stages
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q <= '0;
      limit_q   <= '0;
      step_q    <= '0;
      bound_q   <= '0;
    end else begin
      for (int token = 0; token < 2; token++) begin
        deficit_q[token] <= TIME_W'(DEFICIT_W'(entry_q[STAGE_DEFICIT].depth - 8'(token + 1))
                                    << entry_q[STAGE_DEFICIT].shift);
        limit_q[token] <= now_limit_q + deficit_q[token];
        bound_q[0][token] <= limit_q[token];
        bound_q[1][token] <= limit_q[token] - step_q;
        bound_q[2][token] <= limit_q[token] - (step_q << 1);
      end
      step_q <= step_of(entry_q[STAGE_BOUND].depth, entry_q[STAGE_BOUND].shift);
    end
  end

  // Idle sweep: a bucket left unwritten across two ticks is full, whatever its stored time. The
  // mark comes 2^(time_bits-2) to 2^(time_bits-1) cycles after the last write, so until then the
  // signed difference of stored time and cycle count is exact. It must never come before the
  // longest refill (255 * 2^31 cycles), which holds from time_bits = 41 up. A reduced build must
  // keep token_depth * 2^token_shift below 2^(time_bits-2), as the assertion at the end checks.
  assign tick = now_q[TIME_W-3:0] == '1;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '1;
      full_q <= '1;
    end else if (init_active_i) begin
      idle_q <= '1;
      full_q <= '1;
    end else begin
      for (int instrument = 0; instrument < CFG.instruments; instrument++) begin
        if (resolve_q.valid && AW'(resolve_q.instrument) == AW'(instrument)) begin
          idle_q[instrument] <= 1'b0;
          full_q[instrument] <= 1'b0;
        end else if (tick) begin
          idle_q[instrument] <= 1'b1;
          full_q[instrument] <= idle_q[instrument];
        end
      end
    end
  end

  // Evaluate the next resolution against its own bucket and against each take of the one ahead
  assign option_instrument = AW'(entry_q[STAGE_OPTION].instrument);

  always_comb begin
    if (same(write_q.valid, AW'(write_q.instrument), AW'(entry_q[STAGE_OPTION].instrument))) begin
      option_time = write_q.full_time;
    end else begin
      option_time = entry_q[STAGE_OPTION].full_time;
    end
    option_full = tick ? idle_q[option_instrument] : full_q[option_instrument];
    option_past = earlier(option_time, now_next_q);
    for (int token = 0; token < 2; token++) begin
      option_within[token] = !earlier(bound_q[0][token], option_time);
      option_depth[token]  = entry_q[STAGE_OPTION].depth >= 8'(token + 1);
    end
    option_unlimited     = entry_q[STAGE_OPTION].depth == '0;
    option_base          = (option_full || option_past) ? now_next_q : option_time;

    resolve_d.valid      = entry_q[STAGE_OPTION].valid;
    resolve_d.instrument = entry_q[STAGE_OPTION].instrument;
    resolve_d.adjacent   = entry_q[STAGE_OPTION].adjacent;
    resolve_d.step       = step_q;
    resolve_d.base       = option_base;
    for (int token = 0; token < 2; token++) begin
      resolve_d.own[token] = option_unlimited || (option_depth[token]
          && (option_full || option_past || option_within[token]));
      for (int take = 0; take < TAKES; take++) begin
        resolve_d.option[take][token] = option_unlimited ||
            (option_depth[token] && !earlier(bound_q[take][token], base));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      resolve_q <= '0;
    end else begin
      resolve_q <= resolve_d;
    end
  end

  // Take the bucket from the resolution one cycle back, or from the update's own view
  assign base = resolve_q.adjacent ? write_q.full_time : resolve_q.base;

  always_comb begin
    if (!resolve_q.valid) begin
      instrument_available = '0;
    end else if (!resolve_q.adjacent) begin
      instrument_available = resolve_q.own;
    end else begin
      unique case (taken_q)
        2'd1: instrument_available = resolve_q.option[1];
        2'd2: instrument_available = resolve_q.option[2];
        default: instrument_available = resolve_q.option[0];
      endcase
    end
  end

  // Write back max(F, t) + taken * s, raised to t + 1 if lower. Every later cycle reads the same
  // bucket from it, and a resolution in the next cycle can use it as its base without a compare.
  assign fresh_time = (base == now_q) ? now_next_q : base;
  assign step_once  = base + resolve_q.step;
  assign step_twice = base + (resolve_q.step << 1);

  always_comb begin
    if (resolve_q.step == '0) begin
      write_time = fresh_time;
    end else begin
      unique case (taken_i)
        2'd1: write_time = step_once;
        2'd2: write_time = step_twice;
        default: write_time = fresh_time;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      taken_q <= '0;
    end else begin
      write_q.valid      <= resolve_q.valid;
      write_q.instrument <= resolve_q.instrument;
      write_q.full_time  <= write_time;
      taken_q            <= resolve_q.valid ? taken_i : '0;
    end
  end

  // Refill the global bucket in 1/256 tokens, and reload it when the depth changes
  assign level_limit = LEVEL_W'({global_depth_i, 8'd0});
  assign level_refill = {1'b0, level_q} + (LEVEL_W + 1)'(global_rate_i);
  assign level_capped = (level_refill > {1'b0, level_limit}) ? level_limit : level_refill[LEVEL_W-1:0];

  always_comb begin
    unique case (taken_i)
      2'd1: level_next = level_capped - LEVEL_W'(256);
      2'd2: level_next = level_capped - LEVEL_W'(512);
      default: level_next = level_capped;
    endcase
  end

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
        level_q <= level_next;
      end
    end
  end

  assign global_available[0] = (global_depth_i == '0) || (level_q >= LEVEL_W'(256));
  assign global_available[1] = (global_depth_i == '0) || (level_q >= LEVEL_W'(512));

  assign available_o = instrument_available & global_available;

  // Takes stay within what was offered
  assert property (@(posedge clk) disable iff (!rst_ni) taken_i != 2'd3)
  else $error("tmq_decision_tokens: take count out of range");

  assert property (@(posedge clk) disable iff (!rst_ni) (taken_i != '0) |-> resolve_q.valid)
  else $error("tmq_decision_tokens: tokens taken with no update resolving");

  assert property (@(posedge clk) disable iff (!rst_ni) (taken_i >= 2'd1) |-> available_o[0])
  else $error("tmq_decision_tokens: token taken while none was available");

  assert property (@(posedge clk) disable iff (!rst_ni) (taken_i == 2'd2) |-> available_o[1])
  else $error("tmq_decision_tokens: second token taken while only one was available");

  assert property (@(posedge clk) disable iff (!rst_ni) available_o[1] |-> available_o[0])
  else $error("tmq_decision_tokens: second token offered without the first");

  // The base of a resolution is never behind its cycle
  assert property (@(posedge clk) disable iff (!rst_ni) resolve_q.valid |-> !earlier(base, now_q))
  else $error("tmq_decision_tokens: bucket base behind the resolution cycle");

  // A full refill must be shorter than the idle mark, so a reduced time_bits limits the shift
  assert property (@(posedge clk) disable iff (!rst_ni)
    head_q.valid |-> (64'(slice_i.token_depth) << slice_i.token_shift) < (64'd1 << (TIME_W - 2)))
  else $error("tmq_decision_tokens: refill time of the bucket reaches the idle mark");

  // Global level stays within its depth
  assert property (@(posedge clk) disable iff (!rst_ni)
    (global_depth_i == global_depth_q) |-> level_q <= level_limit)
  else $error("tmq_decision_tokens: global level above its depth");

endmodule
