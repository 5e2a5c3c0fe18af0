// Check of the testbench crypto model against the reference vectors

module tb_crypto_model;
  import ume_tb_crypto_pkg::*;

  initial begin
    int file;
    automatic int count = 0;
    automatic int errors = 0;
    string comment;
    block_t key, plain, expected;
    logic [95:0] iv;
    logic [511:0] line, ciphertext;
    logic [63:0] tag;

    file = $fopen("dv/tests/cases/tb_crypto.hex", "r");
    if (file == 0) $fatal(1, "cannot open dv/tests/cases/tb_crypto.hex");
    void'($fgets(comment, file));
    while ($fscanf(file, "%h %h %h %h %h %h %h", key, plain, expected, iv, line, ciphertext, tag) == 7) begin
      block_t h, mask, x, blocks[4];
      logic [511:0] sealed;
      h = aes128_encrypt(key, '0);
      if (aes128_encrypt(key, plain) !== expected) begin
        errors++;
        $error("vector %0d: AES mismatch", count);
      end

      // Counter blocks 2..5 are the pads, 1 the tag mask
      for (int j = 0; j < 4; j++) begin
        blocks[j] = line[511-128*j-:128] ^ aes128_encrypt(key, {iv, 32'(j + 2)});
        sealed[511-128*j-:128] = blocks[j];
      end
      mask = aes128_encrypt(key, {iv, 32'd1});
      x = ghash4(h, blocks[0], blocks[1], blocks[2], blocks[3], {64'd0, 64'd512});
      if (sealed !== ciphertext) begin
        errors++;
        $error("vector %0d: ciphertext mismatch", count);
      end
      if ((x ^ mask) >> 64 !== 128'(tag)) begin
        errors++;
        $error("vector %0d: tag expected %h seen %h", count, tag, (x ^ mask) >> 64);
      end
      count++;
    end
    $fclose(file);
    $display("tb_crypto_model: %0d vectors, %0d errors", count, errors);
    if (count == 16 && errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
