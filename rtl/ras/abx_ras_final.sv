// Final results and context release

module abx_ras_final
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic    [NUM_CTX-1:0]       i_ready,
    input  status_e [NUM_CTX-1:0]       i_code,
    input  logic    [NUM_CTX-1:0][ 7:0] i_detail,
    input  logic    [NUM_CTX-1:0][63:0] i_addr,
    input  logic    [NUM_CTX-1:0][ 7:0] i_retries,
    input  logic    [NUM_CTX-1:0][31:0] i_cycles,
    input  job_t    [NUM_CTX-1:0]       i_job,
    output logic    [NUM_CTX-1:0]       o_select,
    output logic                        o_final_valid,
    output result_t                     o_final,
    output logic    [NUM_CTX-1:0]       o_release,
    output qid_t                        o_qid,
    output logic    [       15:0]       o_head
);

  localparam logic [31:0] STATUS_BYTES = 32'd16;

  // Fields carried down the pipeline
  typedef struct packed {
    ctx_t        ctx;
    qid_t        qid;
    logic [15:0] head;
    status_e     code;
    logic [7:0]  detail;
    logic [63:0] addr;
    logic [7:0]  retries;
    logic [31:0] cycles;
    logic        status_valid;
    logic [63:0] status_addr;
    logic        wide;
  } carry_t;

  logic [NUM_CTX-1:0] grant;
  ctx_t grant_idx;
  logic grant_valid;

  abx_rr_arb #(
      .N(NUM_CTX)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_ready),
      .i_accept   (1'b1),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_valid    (grant_valid)
  );

  assign o_select = grant;

  // Stage 1: take the granted context's record and job fields
  logic s1_valid_r;
  carry_t s1_r;
  logic [15:0] s1_m_r;
  logic [15:0] s1_n_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_r <= '0;
      s1_m_r <= '0;
      s1_n_r <= '0;
    end else begin
      s1_valid_r <= grant_valid;
      if (grant_valid) begin
        s1_r.ctx <= grant_idx;
        s1_r.qid <= i_job[grant_idx].qid;
        s1_r.head <= i_job[grant_idx].head;
        s1_r.code <= i_code[grant_idx];
        s1_r.detail <= i_detail[grant_idx];
        s1_r.addr <= i_addr[grant_idx];
        s1_r.retries <= i_retries[grant_idx];
        s1_r.cycles <= i_cycles[grant_idx];
        s1_r.status_valid <= i_job[grant_idx].status_valid;
        s1_r.status_addr <= i_job[grant_idx].status_addr;
        s1_r.wide <= out_bytes(i_job[grant_idx].cmd.fmt.out_fmt) == 3'd4;
        s1_m_r <= i_job[grant_idx].cmd.m;
        s1_n_r <= i_job[grant_idx].cmd.n;
      end
    end
  end

  // Stage 2: two 16 x 8 partial products of M x N
  logic s2_valid_r;
  carry_t s2_r;
  logic [23:0] s2_low_r;
  logic [23:0] s2_high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_r <= '0;
      s2_low_r <= '0;
      s2_high_r <= '0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_r <= s1_r;
      s2_low_r <= 24'(s1_m_r) * 24'(s1_n_r[7:0]);
      s2_high_r <= 24'(s1_m_r) * 24'(s1_n_r[15:8]);
    end
  end

  // Stage 3: sum the partial products
  logic s3_valid_r;
  carry_t s3_r;
  logic [31:0] s3_elems_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      s3_r <= '0;
      s3_elems_r <= '0;
    end else begin
      s3_valid_r <= s2_valid_r;
      s3_r <= s2_r;
      s3_elems_r <= {8'd0, s2_low_r} + {s2_high_r, 8'd0};
    end
  end

  // Stage 4: used length, wrapping at 2^32 like the used element
  logic [31:0] used_len;
  logic [31:0] d_bytes;

  assign d_bytes = s3_r.wide ? {s3_elems_r[29:0], 2'b00} : s3_elems_r;

  always_comb begin
    if (!s3_r.status_valid) begin
      used_len = '0;
    end else if (s3_r.code != ST_OK) begin
      used_len = STATUS_BYTES;
    end else begin
      used_len = d_bytes + STATUS_BYTES;
    end
  end

  logic out_valid_r;
  result_t out_r;
  qid_t out_qid_r;
  logic [15:0] out_head_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_r <= '0;
      out_qid_r <= '0;
      out_head_r <= '0;
    end else begin
      out_valid_r <= s3_valid_r;
      out_r.ctx <= s3_r.ctx;
      out_r.code <= s3_r.code;
      out_r.detail <= s3_r.detail;
      out_r.retries <= s3_r.retries;
      out_r.cycles <= s3_r.cycles;
      out_r.fault_addr <= s3_r.addr;
      out_r.status_valid <= s3_r.status_valid;
      out_r.status_addr <= s3_r.status_addr;
      out_r.used_len <= used_len;
      out_qid_r <= s3_r.qid;
      out_head_r <= s3_r.head;
    end
  end

  assign o_final_valid = out_valid_r;
  assign o_final = out_r;
  assign o_qid = out_qid_r;
  assign o_head = out_head_r;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_release
    assign o_release[c] = out_valid_r && out_r.ctx == ctx_t'(c);
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property ($onehot0(o_release));
  assert property (o_final_valid == (o_release != '0));
  // A context is in the pipeline at most once
  assert property (grant_valid |-> !(s1_valid_r && s1_r.ctx == grant_idx) &&
                   !(s2_valid_r && s2_r.ctx == grant_idx) &&
                   !(s3_valid_r && s3_r.ctx == grant_idx) &&
                   !(out_valid_r && out_r.ctx == grant_idx));
`endif

endmodule : abx_ras_final
