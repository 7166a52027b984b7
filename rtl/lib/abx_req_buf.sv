// Two-entry request buffer

// The head entry is presented from flops and o_ready comes from flops, so the
// consumer's ready only holds or advances the head. A presented entry is never
// withdrawn: i_drop empties the entry behind the head, refuses the input of its
// cycle and marks a waiting head stale, and the head still leaves on its grant.
// VOTE triplicates every flop for units under the upset target.
module abx_req_buf #(
    parameter int unsigned WIDTH = 8,
    parameter bit          VOTE  = 1'b0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_drop,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data,
    output logic             o_stale,
    output logic             o_empty
);

  typedef struct packed {
    logic head_valid;
    logic tail_valid;
    logic stale;
  } ctl_t;

  ctl_t             ctl_nxt;
  ctl_t             ctl;
  logic             push;
  logic             pop;
  logic             head_load;
  logic             tail_load;
  logic [WIDTH-1:0] head_nxt;
  logic [WIDTH-1:0] head;
  logic [WIDTH-1:0] tail_nxt;
  logic [WIDTH-1:0] tail;

  // Accept only with a free tail, known from flops
  assign o_ready = !ctl.tail_valid && i_rst_n;
  assign push = i_valid && o_ready && !i_drop;
  assign pop = o_valid && i_ready;

  // Refill the head from the tail first, else from the input
  assign head_load = !ctl.head_valid || pop;
  assign tail_load = push && ctl.head_valid;

  always_comb begin
    ctl_nxt = ctl;
    if (head_load) begin
      ctl_nxt.head_valid = (ctl.tail_valid && !i_drop) || push;
      ctl_nxt.stale = 1'b0;
    end
    ctl_nxt.tail_valid = (ctl.tail_valid || tail_load) && !pop && !i_drop;
    if (i_drop && ctl.head_valid && !pop) begin
      ctl_nxt.stale = 1'b1;
    end
  end

  assign head_nxt = head_load ? (ctl.tail_valid ? tail : i_data) : head;
  assign tail_nxt = tail_load ? i_data : tail;

  // Store the entries, voted where upsets must be outvoted
  if (VOTE) begin : g_vote
    abx_vote #(
        .WIDTH($bits(ctl_t))
    ) u_ctl (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (ctl_nxt),
        .o_q    (ctl)
    );

    abx_vote #(
        .WIDTH(WIDTH)
    ) u_head (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (head_nxt),
        .o_q    (head)
    );

    abx_vote #(
        .WIDTH(WIDTH)
    ) u_tail (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (tail_nxt),
        .o_q    (tail)
    );
  end else begin : g_plain
    ctl_t             ctl_r;
    logic [WIDTH-1:0] head_r;
    logic [WIDTH-1:0] tail_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ctl_r <= '0;
      end else begin
        ctl_r <= ctl_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      head_r <= head_nxt;
      tail_r <= tail_nxt;
    end

    assign ctl  = ctl_r;
    assign head = head_r;
    assign tail = tail_r;
  end

  assign o_valid = ctl.head_valid && i_rst_n;
  assign o_data  = head;
  assign o_stale = ctl.stale;
  assign o_empty = !ctl.head_valid;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Keep the presented entry until it is taken
  assert property (o_valid && !i_ready |=> o_valid && $stable(o_data));
  // Fill from the head
  assert property (ctl.tail_valid |-> ctl.head_valid);
  // A stale head is one that was waiting
  assert property (o_stale |-> o_valid);
  // Drop everything behind the presented entry
  assert property (i_drop |=> !ctl.tail_valid);
  assert property (i_drop && !(o_valid && !i_ready) |=> !o_valid);
`endif

endmodule : abx_req_buf
