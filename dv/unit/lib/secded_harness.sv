// SECDED encoder and decoder harness

// The expected decode comes from a syndrome table that is built here by
// flipping single bits of codewords encoded with the H matrix columns.
module secded_harness
  import abx_secded_pkg::*;
#(
    parameter int ADDR_W = 16,
    parameter int SEED   = 1
) (
    output logic done
);

  localparam int CODEWORDS = 6;

  logic [DATA_W-1:0] enc_data;
  logic [ADDR_W-1:0] enc_addr;
  logic [CODE_W-1:0] enc_code;
  logic [CODE_W-1:0] dec_code;
  logic [ADDR_W-1:0] dec_addr;
  logic [DATA_W-1:0] dec_data;
  logic dec_corrected;
  logic dec_uncorrectable;
  logic [CHECK_W-1:0] dec_syndrome;

  string name;
  int errors;
  int checks;
  int position_of[int];
  int aliases;
  int miscorrected;

  abx_secded_enc #(
      .ADDR_W(ADDR_W)
  ) u_enc (
      .i_data(enc_data),
      .i_addr(enc_addr),
      .o_code(enc_code)
  );

  abx_secded_dec #(
      .ADDR_W(ADDR_W)
  ) u_dec (
      .i_code         (dec_code),
      .i_addr         (dec_addr),
      .o_data         (dec_data),
      .o_corrected    (dec_corrected),
      .o_uncorrectable(dec_uncorrectable),
      .o_syndrome     (dec_syndrome)
  );

  function automatic void fail(input string message);
    errors++;
    if (errors <= 10) begin
      $display("%s: %s", name, message);
    end
  endfunction

  function automatic int weight(input logic [CHECK_W-1:0] value);
    return $countones(value);
  endfunction

  // Column of H for code bit 0 to 71
  function automatic logic [CHECK_W-1:0] code_column(input int position);
    if (position < DATA_W) begin
      return DATA_COLUMN[position];
    end
    return CHECK_W'(1) << (position - DATA_W);
  endfunction

  // Sum the columns of every set data and address bit
  function automatic logic [CHECK_W-1:0] model_check(input logic [DATA_W-1:0] data,
                                                     input logic [ADDR_W-1:0] addr);
    logic [CHECK_W-1:0] check;
    check = '0;
    for (int i = 0; i < DATA_W; i++) begin
      if (data[i]) begin
        check ^= DATA_COLUMN[i];
      end
    end
    for (int i = 0; i < ADDR_W; i++) begin
      if (addr[i]) begin
        check ^= ADDR_COLUMN[i];
      end
    end
    return check;
  endfunction

  function automatic logic [CODE_W-1:0] model_encode(input logic [DATA_W-1:0] data,
                                                     input logic [ADDR_W-1:0] addr);
    return {model_check(data, addr), data};
  endfunction

  function automatic logic [CHECK_W-1:0] model_syndrome(input logic [CODE_W-1:0] code,
                                                        input logic [ADDR_W-1:0] addr);
    return model_check(code[DATA_W-1:0], addr) ^ code[CODE_W-1:DATA_W];
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'($urandom());
  endfunction

  // Check the columns before anything else relies on them
  task automatic check_matrix();
    for (int i = 0; i < DATA_W; i++) begin
      if (weight(DATA_COLUMN[i]) % 2 != 1) fail($sformatf("data column %0d has even weight", i));
      for (int j = 0; j < i; j++) begin
        if (DATA_COLUMN[i] == DATA_COLUMN[j])
          fail($sformatf("data columns %0d and %0d match", i, j));
      end
    end
    for (int i = 0; i < ADDR_MAX_W; i++) begin
      if (ADDR_COLUMN[i] == '0 || weight(
              ADDR_COLUMN[i]
          ) % 2 != 0 || !ADDR_COLUMN[i][CHECK_W-1]) begin
        fail($sformatf("address column %0d is %h", i, ADDR_COLUMN[i]));
      end
      for (int j = 0; j < i; j++) begin
        if (ADDR_COLUMN[i] == ADDR_COLUMN[j])
          fail($sformatf("address columns %0d and %0d match", i, j));
      end
    end
  endtask

  // Flip single bits of a codeword to find the syndrome of every position
  task automatic build_table();
    logic [ ADDR_W-1:0] addr;
    logic [ CODE_W-1:0] code;
    logic [CHECK_W-1:0] syndrome;
    addr = random_addr();
    code = model_encode(random_data(), addr);
    for (int position = 0; position < CODE_W; position++) begin
      syndrome = model_syndrome(code ^ (CODE_W'(1) << position), addr);
      if (syndrome == '0 || position_of.exists(int'(syndrome))) begin
        fail($sformatf("bit %0d has syndrome %h, zero or shared", position, syndrome));
      end else begin
        position_of[int'(syndrome)] = position;
      end
    end
    if (position_of.size() != CODE_W) begin
      fail($sformatf("%0d distinct single-bit syndromes", position_of.size()));
    end
  endtask

  // Decode one word and compare with the table
  task automatic decode(input logic [CODE_W-1:0] code, input logic [ADDR_W-1:0] addr,
                        input logic [DATA_W-1:0] written, input int expect_class);
    logic [CHECK_W-1:0] syndrome;
    logic [DATA_W-1:0] data;
    int found;
    dec_code = code;
    dec_addr = addr;
    #1;
    checks++;
    syndrome = model_syndrome(code, addr);
    data = code[DATA_W-1:0];
    found = 0;
    if (syndrome != '0 && position_of.exists(int'(syndrome))) begin
      found = 1;
      if (position_of[int'(syndrome)] < DATA_W) begin
        data[position_of[int'(syndrome)]] = !data[position_of[int'(syndrome)]];
      end
    end
    if (dec_syndrome != syndrome) begin
      fail($sformatf("syndrome %h, expected %h", dec_syndrome, syndrome));
    end
    if (dec_corrected != (found == 1) || dec_uncorrectable != (syndrome != '0 && found == 0)) begin
      fail($sformatf(
           "syndrome %h flagged corrected %0b uncorrectable %0b",
           syndrome,
           dec_corrected,
           dec_uncorrectable
           ));
    end
    if (!dec_uncorrectable && dec_data != data) begin
      fail($sformatf("data %h, expected %h", dec_data, data));
    end
    // Check the class the caller expects: 0 clean, 1 corrected, 2 uncorrectable
    if (expect_class == 0 && (dec_corrected || dec_uncorrectable || dec_data != written)) begin
      fail("clean word reported an error");
    end
    if (expect_class == 1 && (!dec_corrected || dec_data != written)) begin
      fail($sformatf("single error not corrected (syndrome %h)", syndrome));
    end
    if (expect_class == 2 && !dec_uncorrectable) begin
      fail($sformatf("error not flagged uncorrectable (syndrome %h)", syndrome));
    end
  endtask

  initial begin
    logic [DATA_W-1:0] data;
    logic [ADDR_W-1:0] addr;
    logic [CODE_W-1:0] code;
    name = $sformatf("abx_secded ADDR_W=%0d", ADDR_W);
    void'($urandom(SEED));
    done = 1'b0;
    errors = 0;
    checks = 0;
    aliases = 0;
    miscorrected = 0;

    $display("%s: columns and syndrome table", name);
    check_matrix();
    build_table();

    $display("%s: encoder", name);
    for (int trial = 0; trial < 5000; trial++) begin
      enc_data = (trial < 2) ? {DATA_W{trial[0]}} : random_data();
      enc_addr = (trial < 2) ? {ADDR_W{trial[0]}} : random_addr();
      #1;
      checks++;
      if (enc_code != model_encode(enc_data, enc_addr)) begin
        fail($sformatf("code %h for %h at %h", enc_code, enc_data, enc_addr));
      end
    end

    $display("%s: every single and double bit error", name);
    for (int word = 0; word < CODEWORDS; word++) begin
      data = random_data();
      addr = random_addr();
      code = model_encode(data, addr);
      decode(code, addr, data, 0);
      for (int i = 0; i < CODE_W; i++) begin
        decode(code ^ (CODE_W'(1) << i), addr, data, 1);
        for (int j = 0; j < i; j++) begin
          decode(code ^ (CODE_W'(1) << i) ^ (CODE_W'(1) << j), addr, data, 2);
        end
      end
    end

    $display("%s: random errors of three to eight bits", name);
    for (int trial = 0; trial < 20000; trial++) begin
      logic [CODE_W-1:0] flips;
      int bits;
      data  = random_data();
      addr  = random_addr();
      flips = '0;
      bits  = $urandom_range(8, 3);
      while ($countones(
          flips
      ) < bits) begin
        flips[$urandom_range(CODE_W-1)] = 1'b1;
      end
      decode(model_encode(data, addr) ^ flips, addr, data, -1);
      if (dec_corrected) begin
        miscorrected++;
      end
    end

    $display("%s: wrong line address", name);
    for (int word = 0; word < CODEWORDS; word++) begin
      data = random_data();
      addr = random_addr();
      code = model_encode(data, addr);
      for (int i = 0; i < ADDR_W; i++) begin
        decode(code, addr ^ (ADDR_W'(1) << i), data, 2);
        for (int j = 0; j < i; j++) begin
          decode(code, addr ^ (ADDR_W'(1) << i) ^ (ADDR_W'(1) << j), data, 2);
          for (int k = 0; k < j; k++) begin
            decode(code, addr ^ (ADDR_W'(1) << i) ^ (ADDR_W'(1) << j) ^ (ADDR_W'(1) << k), data, 2);
          end
        end
      end
    end

    // Count the four-bit address differences that cancel, as documented
    for (int i = 0; i < ADDR_W; i++) begin
      for (int j = 0; j < i; j++) begin
        for (int k = 0; k < j; k++) begin
          for (int l = 0; l < k; l++) begin
            if ((ADDR_COLUMN[i] ^ ADDR_COLUMN[j] ^ ADDR_COLUMN[k] ^ ADDR_COLUMN[l]) == '0) begin
              aliases++;
            end
          end
        end
      end
    end
    // Show the documented alias of address bits 0, 1, 2 and 7
    if (ADDR_W >= 8) begin
      if ((ADDR_COLUMN[0] ^ ADDR_COLUMN[1] ^ ADDR_COLUMN[2] ^ ADDR_COLUMN[7]) != '0) begin
        fail("address bits 0, 1, 2 and 7 do not cancel");
      end
      data = random_data();
      addr = random_addr();
      decode(model_encode(data, addr), addr ^ ADDR_W'(8'h87), data, 0);
    end

    $display("%s: address error with a data error", name);
    for (int trial = 0; trial < 5000; trial++) begin
      data = random_data();
      addr = random_addr();
      decode(model_encode(data, addr) ^ (CODE_W'(1) << $urandom_range(CODE_W - 1)),
             addr ^ (ADDR_W'(1) << $urandom_range(ADDR_W - 1)), data, -1);
    end

    if (errors == 0) begin
      $display("PASS %s (%0d decodes, %0d wide errors miscorrected, %0d address aliases)", name,
               checks, miscorrected, aliases);
    end else begin
      $display("FAIL %s (%0d errors)", name, errors);
    end
    done = 1'b1;
  end

endmodule : secded_harness
