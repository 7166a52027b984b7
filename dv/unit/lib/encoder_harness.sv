// Priority and one-hot encoder harness

module encoder_harness #(
    parameter int N    = 4,
    parameter int SEED = 1
) (
    output logic done
);

  localparam int IDX_W = $clog2(N);
  localparam int EXHAUSTIVE_N = 12;

  logic [N-1:0] req;
  logic prio_valid;
  logic [IDX_W-1:0] prio_idx;
  logic [N-1:0] prio_onehot;
  logic [N-1:0] onehot_in;
  logic onehot_valid;
  logic [IDX_W-1:0] onehot_idx;
  logic [N-1:0] onehot_out;

  int prio_errors;
  int onehot_errors;
  int vectors;

  abx_prio_enc #(
      .N(N)
  ) u_prio (
      .i_req   (req),
      .o_valid (prio_valid),
      .o_idx   (prio_idx),
      .o_onehot(prio_onehot)
  );

  abx_onehot_to_idx #(
      .N(N)
  ) u_onehot (
      .i_req   (onehot_in),
      .o_valid (onehot_valid),
      .o_idx   (onehot_idx),
      .o_onehot(onehot_out)
  );

  // Compare with a linear scan for the lowest set bit
  task automatic check_prio(input logic [N-1:0] value);
    int lowest;
    req = value;
    #1;
    lowest = -1;
    for (int i = N - 1; i >= 0; i--) begin
      if (value[i]) begin
        lowest = i;
      end
    end
    vectors++;
    if (prio_valid != (lowest >= 0)
        || (lowest >= 0 && (int'(prio_idx) != lowest || prio_onehot != N'(1) << lowest))
        || (lowest < 0 && prio_onehot != '0)) begin
      prio_errors++;
      if (prio_errors <= 10) begin
        $display("abx_prio_enc N=%0d: %b gave valid %0b idx %0d onehot %b", N, value, prio_valid,
                 prio_idx, prio_onehot);
      end
    end
  endtask

  task automatic check_onehot(input int position);
    onehot_in = (position < 0) ? '0 : N'(1) << position;
    #1;
    if (onehot_valid != (position >= 0) || onehot_out != onehot_in
        || (position >= 0 && int'(onehot_idx) != position)) begin
      onehot_errors++;
      $display("abx_onehot_to_idx N=%0d: %b gave valid %0b idx %0d", N, onehot_in, onehot_valid,
               onehot_idx);
    end
  endtask

  initial begin
    void'($urandom(SEED));
    done = 1'b0;
    prio_errors = 0;
    onehot_errors = 0;
    vectors = 0;
    onehot_in = '0;
    if (N <= EXHAUSTIVE_N) begin
      for (int value = 0; value < (1 << N); value++) begin
        check_prio(N'(value));
      end
    end else begin
      check_prio('0);
      for (int i = 0; i < N; i++) begin
        check_prio(N'(1) << i);
        check_prio(~((N'(1) << i) - 1'b1));
      end
      // Thin the random vectors so high positions win too
      for (int trial = 0; trial < 20000; trial++) begin
        logic [N-1:0] value;
        for (int i = 0; i < N; i++) begin
          value[i] = ($urandom_range(N - 1) < (trial % 4) + 1);
        end
        check_prio(value);
      end
    end
    for (int position = -1; position < N; position++) begin
      check_onehot(position);
    end

    if (prio_errors == 0) begin
      $display("PASS abx_prio_enc N=%0d (%0d vectors)", N, vectors);
    end else begin
      $display("FAIL abx_prio_enc N=%0d (%0d errors)", N, prio_errors);
    end
    if (onehot_errors == 0) begin
      $display("PASS abx_onehot_to_idx N=%0d (%0d vectors)", N, N + 1);
    end else begin
      $display("FAIL abx_onehot_to_idx N=%0d (%0d errors)", N, onehot_errors);
    end
    done = 1'b1;
  end

endmodule : encoder_harness
