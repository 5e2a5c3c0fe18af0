// Crypto unit vectors

package tb_crypto_vectors_pkg;

  typedef struct {
    bit tree;
    int slot;
    logic [127:0] key;
    logic [127:0] round_key;
    logic [127:0] power[5];
  } key_vec_t;

  typedef struct {
    int key;
    logic [127:0] plain;
    logic [127:0] cipher;
  } aes_vec_t;

  typedef struct {
    int key;
    logic [95:0] iv;
    logic [511:0] plain;
    logic [511:0] cipher;
    logic [127:0] mask;
    logic [127:0] pad[4];
    logic [127:0] ghash;
    logic [63:0] tag;
  } line_vec_t;

  typedef struct {
    int key;
    logic [39:0] addr;
    logic [511:0] child;
    logic [127:0] ghash;
    logic [63:0] mac;
  } tree_vec_t;

  key_vec_t keys[$];
  aes_vec_t blocks[$];
  line_vec_t lines[$];
  tree_vec_t nodes[$];

  function automatic int open_cases(string name);
    int file;
    string header;
    file = $fopen({"dv/tests/cases/", name}, "r");
    if (file == 0) $fatal(1, "cannot open dv/tests/cases/%s", name);
    void'($fgets(header, file));
    return file;
  endfunction

  // Read every vector file once
  function automatic void load();
    int file;
    key_vec_t k;
    aes_vec_t a;
    line_vec_t l;
    tree_vec_t t;

    file = open_cases("crypto_keys.hex");
    while ($fscanf(
        file,
        "%h %h %h %h %h %h %h %h %h",
        k.tree,
        k.slot,
        k.key,
        k.round_key,
        k.power[0],
        k.power[1],
        k.power[2],
        k.power[3],
        k.power[4]
    ) == 9) begin
      keys.push_back(k);
    end
    $fclose(file);

    file = open_cases("crypto_aes.hex");
    while ($fscanf(file, "%h %h %h", a.key, a.plain, a.cipher) == 3) blocks.push_back(a);
    $fclose(file);

    file = open_cases("crypto_lines.hex");
    while ($fscanf(
        file,
        "%h %h %h %h %h %h %h %h %h %h %h",
        l.key,
        l.iv,
        l.plain,
        l.cipher,
        l.mask,
        l.pad[0],
        l.pad[1],
        l.pad[2],
        l.pad[3],
        l.ghash,
        l.tag
    ) == 11) begin
      lines.push_back(l);
    end
    $fclose(file);

    file = open_cases("crypto_tree.hex");
    while ($fscanf(
        file, "%h %h %h %h %h", t.key, t.addr, t.child, t.ghash, t.mac
    ) == 5) begin
      nodes.push_back(t);
    end
    $fclose(file);

    $display("vectors: %0d keys, %0d blocks, %0d lines, %0d nodes", keys.size(), blocks.size(),
             lines.size(), nodes.size());
    if (keys.size() != 11 || blocks.size() != 96 || lines.size() != 48 || nodes.size() != 32) begin
      $fatal(1, "vector files are incomplete");
    end
  endfunction

endpackage
