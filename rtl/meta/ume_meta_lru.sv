// Least recently used way of each set

module ume_meta_lru #(
    parameter int unsigned SETS = 64,
    parameter int unsigned WAYS = 8,
    localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1,
    localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Make a way the newest of its set
    input logic             i_touch,
    input logic [SET_W-1:0] i_touch_set,
    input logic [WAY_W-1:0] i_touch_way,

    // Oldest way among the candidates of one set
    input  logic [SET_W-1:0] i_pick_set,
    input  logic [ WAYS-1:0] i_pick_cand,
    output logic             o_pick_any,
    output logic [WAY_W-1:0] o_pick_way
);

  typedef logic [WAY_W-1:0] age_t;

  // Each set holds the ages 0 (newest) to WAYS-1 (oldest) once each
  age_t [SETS-1:0][WAYS-1:0] age_r;

  // Age the ways that were newer than the touched one
  age_t [WAYS-1:0] touch_age;
  age_t touch_old;

  always_comb begin
    touch_old = age_r[i_touch_set][i_touch_way];
    for (int w = 0; w < WAYS; w++) begin
      touch_age[w] = age_r[i_touch_set][w];
      if (w == int'(i_touch_way)) begin
        touch_age[w] = '0;
      end else if (age_r[i_touch_set][w] < touch_old) begin
        touch_age[w] = age_r[i_touch_set][w] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SETS; s++) begin
        for (int w = 0; w < WAYS; w++) begin
          age_r[s][w] <= age_t'(w);
        end
      end
    end else if (i_touch) begin
      age_r[i_touch_set] <= touch_age;
    end
  end

  // Pick the candidate that is older than every other candidate
  logic [WAYS-1:0] pick_vec;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      pick_vec[w] = i_pick_cand[w];
      for (int v = 0; v < WAYS; v++) begin
        if (v != w && i_pick_cand[v] && !(age_r[i_pick_set][v] < age_r[i_pick_set][w])) begin
          pick_vec[w] = 1'b0;
        end
      end
    end
    o_pick_any = |pick_vec;
    o_pick_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (pick_vec[w]) o_pick_way = WAY_W'(w);
    end
  end

  // Assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_pick_set, i_pick_cand}
  ) |-> $onehot0(
      pick_vec
  ) && (o_pick_any == (|i_pick_cand)))
  else $error("lru: ages of a set are not distinct");

endmodule
