// =============================================================================
// fv_fifo.sv : FIFO order, occupancy and handshake properties
// =============================================================================

module fv_fifo #(
  parameter int unsigned Depth  = 2,
  parameter int unsigned DataW  = 4,
  parameter int unsigned Cycles = 20000
) (
`ifdef FORMAL
  input logic             clk_i,
  input logic             rst_ni,
  input logic             flush_i,
  input logic             in_valid_i,
  input logic [DataW-1:0] in_data_i,
  input logic             out_ready_i,
  input logic             pick_a_i,
  input logic             pick_b_i
`endif
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned ModelW = CountW + 1;

  typedef logic [DataW-1:0] data_t;

  // ===========================================================================
  // Simulation inputs
  // ===========================================================================

`ifndef FORMAL
  logic  clk_i;
  logic  rst_ni;
  logic  flush_i;
  logic  in_valid_i;
  data_t in_data_i;
  logic  out_ready_i;
  logic  pick_a_i;
  logic  pick_b_i;
  int    cycle;
  int    a_seen;
  int    b_seen;
`endif

  // ===========================================================================
  // Unit
  // ===========================================================================

  logic               in_ready;
  logic               out_valid;
  data_t              out_data;
  logic  [CountW-1:0] count;

  vz_fifo #(
    .Depth (Depth),
    .data_t(data_t)
  ) u_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data),
    .count_o    (count)
  );

  // ===========================================================================
  // Reference occupancy
  // ===========================================================================

  logic              push;
  logic              pop;
  logic [ModelW-1:0] model_count_q;
  logic              up_q;

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q <= '0;
      up_q          <= 1'b0;
    end else begin
      up_q <= 1'b1;
      if (flush_i) begin
        model_count_q <= '0;
      end else begin
        model_count_q <= model_count_q + ModelW'(push) - ModelW'(pop);
      end
    end
  end

  // ===========================================================================
  // Two tracked elements
  // ===========================================================================

  // A is any element pushed while neither is inside, B any element pushed
  // after A while A is still inside. Each keeps the number of elements ahead
  // of it, so its delivery slot is known without looking into the unit.
  logic               a_in_q;
  logic               b_in_q;
  data_t              a_data_q;
  data_t              b_data_q;
  logic  [ModelW-1:0] a_ahead_q;
  logic  [ModelW-1:0] b_ahead_q;
  logic               a_take;
  logic               b_take;
  logic               a_out;
  logic               b_out;
  logic  [ModelW-1:0] ahead_now;

  assign ahead_now = model_count_q - ModelW'(pop);
  assign a_take    = push && !flush_i && pick_a_i && !a_in_q && !b_in_q;
  assign b_take    = push && !flush_i && pick_b_i && a_in_q && !b_in_q;
  assign a_out     = pop && a_in_q && (a_ahead_q == '0);
  assign b_out     = pop && b_in_q && (b_ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_in_q    <= 1'b0;
      b_in_q    <= 1'b0;
      a_data_q  <= '0;
      b_data_q  <= '0;
      a_ahead_q <= '0;
      b_ahead_q <= '0;
    end else if (flush_i) begin
      a_in_q <= 1'b0;
      b_in_q <= 1'b0;
    end else begin
      if (a_take) begin
        a_in_q    <= 1'b1;
        a_data_q  <= in_data_i;
        a_ahead_q <= ahead_now;
      end else if (a_out) begin
        a_in_q <= 1'b0;
      end else if (pop) begin
        a_ahead_q <= a_ahead_q - 1'b1;
      end

      if (b_take) begin
        b_in_q    <= 1'b1;
        b_data_q  <= in_data_i;
        b_ahead_q <= ahead_now;
      end else if (b_out) begin
        b_in_q <= 1'b0;
      end else if (pop) begin
        b_ahead_q <= b_ahead_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Output hold
  // ===========================================================================

  logic  hold_q;
  data_t hold_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q      <= 1'b0;
      hold_data_q <= '0;
    end else begin
      hold_q      <= out_valid && !out_ready_i && !flush_i;
      hold_data_q <= out_data;
    end
  end

  // ===========================================================================
  // Simulation stimulus
  // ===========================================================================

`ifndef FORMAL
  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = !clk_i;
  end

  // random traffic with rare flushes and resets, changed on the falling edge
  initial begin
    rst_ni      = 1'b0;
    flush_i     = 1'b0;
    in_valid_i  = 1'b0;
    in_data_i   = '0;
    out_ready_i = 1'b0;
    pick_a_i    = 1'b0;
    pick_b_i    = 1'b0;
    a_seen      = 0;
    b_seen      = 0;
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      rst_ni      = (cycle >= 2) && ($urandom_range(999) != 0);
      flush_i     = ($urandom_range(63) == 0);
      in_valid_i  = ($urandom_range(99) < 60);
      in_data_i   = data_t'($urandom);
      out_ready_i = ($urandom_range(99) < 55);
      pick_a_i    = ($urandom_range(3) == 0);
      pick_b_i    = ($urandom_range(3) == 0);
    end
    // a second element can be inside with the first one only from Depth 2
    if ((a_seen == 0) || ((Depth > 1) && (b_seen == 0))) begin
      $fatal(1, "fv_fifo: tracked elements never delivered");
    end
    $display("fv_fifo Depth=%0d: %0d cycles, %0d first and %0d second elements delivered", Depth,
             Cycles, a_seen, b_seen);
    $finish;
  end

  always @(posedge clk_i) begin
    if (rst_ni && a_out) begin
      a_seen <= a_seen + 1;
    end
    if (rst_ni && b_out) begin
      b_seen <= b_seen + 1;
    end
  end
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  // verilog_format: off
`ifdef FORMAL
  // every trace starts in reset
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      f_start_reset: assume (!rst_ni);
    end
  end

  f_a_data: assert property (@(posedge clk_i) !rst_ni || !a_out || (out_data == a_data_q));
  f_b_data: assert property (@(posedge clk_i) !rst_ni || !b_out || (out_data == b_data_q));
  f_order: assert property (@(posedge clk_i) !rst_ni || !b_out || !a_in_q);
  f_count: assert property (@(posedge clk_i) !rst_ni || (ModelW'(count) == model_count_q));
  f_valid: assert property (@(posedge clk_i) !rst_ni || (out_valid == (model_count_q != '0)));
  f_no_overflow: assert property (@(posedge clk_i)
    !rst_ni || !in_ready || (model_count_q < ModelW'(Depth)));
  f_ready: assert property (@(posedge clk_i)
    !rst_ni || !up_q || (in_ready == (model_count_q != ModelW'(Depth))));
  f_stable: assert property (@(posedge clk_i)
    !rst_ni || !hold_q || (out_valid && (out_data == hold_data_q)));

  // tracking invariants, true by construction and stated to help induction
  f_a_slot: assert property (@(posedge clk_i) !rst_ni || !a_in_q || (a_ahead_q < model_count_q));
  f_b_slot: assert property (@(posedge clk_i)
    !rst_ni || !b_in_q || ((b_ahead_q < model_count_q) && (!a_in_q || (a_ahead_q < b_ahead_q))));

  c_pair: cover property (@(posedge clk_i) rst_ni && b_out && (model_count_q == ModelW'(Depth)));
  c_flush_full: cover property (@(posedge clk_i) rst_ni && flush_i && !in_ready && up_q);
`else
  a_a_data: assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_out |-> out_data == a_data_q);

  a_b_data: assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_out |-> out_data == b_data_q);

  a_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_out |-> !a_in_q);

  a_count: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ModelW'(count) == model_count_q);

  a_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid == (model_count_q != '0));

  a_no_overflow: assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_ready |-> model_count_q < ModelW'(Depth));

  a_ready: assert property (@(posedge clk_i) disable iff (!rst_ni)
    up_q |-> in_ready == (model_count_q != ModelW'(Depth)));

  a_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid && !out_ready_i && !flush_i |=> out_valid && $stable(out_data));

  a_a_slot: assert property (@(posedge clk_i) disable iff (!rst_ni)
    a_in_q |-> a_ahead_q < model_count_q);

  a_b_slot: assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_in_q |-> b_ahead_q < model_count_q && (!a_in_q || a_ahead_q < b_ahead_q));
`endif
  // verilog_format: on

endmodule
