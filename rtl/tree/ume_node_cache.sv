// Tree node cache

module ume_node_cache
  import ume_pkg::*;
#(
    parameter  int unsigned SETS   = NODE_SETS,
    parameter  int unsigned WAYS   = NODE_WAYS,
    localparam int unsigned SET_W  = (SETS > 1) ? $clog2(SETS) : 1,
    localparam int unsigned WAY_W  = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned LINES  = SETS * WAYS,
    localparam int unsigned LINE_W = (LINES > 1) ? $clog2(LINES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Commands
    input  logic                        i_cmd_valid,
    output logic                        o_cmd_ready,
    input  node_op_e                    i_cmd_op,
    input  logic       [     JOB_W-1:0] i_cmd_tag,
    input  level_t                      i_cmd_level,
    input  logic       [NODE_IDX_W-1:0] i_cmd_index,
    input  logic       [           2:0] i_cmd_entry,
    input  mac_t                        i_cmd_mac,
    input  tree_node_t                  i_cmd_node,

    // Responses, always accepted
    output logic                        o_rsp_valid,
    output node_op_e                    o_rsp_op,
    output logic       [     JOB_W-1:0] o_rsp_tag,
    output level_t                      o_rsp_level,
    output logic       [NODE_IDX_W-1:0] o_rsp_index,
    output logic                        o_rsp_hit,
    output tree_node_t                  o_rsp_node,
    output logic                        o_rsp_victim,
    output level_t                      o_rsp_victim_level,
    output logic       [NODE_IDX_W-1:0] o_rsp_victim_index,

    // Drop of the nodes inside an initialization region, one set a cycle
    input logic                   i_drop_valid,
    input logic       [SET_W-1:0] i_drop_set,
    input init_span_t             i_span,

    output logic o_busy
);

  typedef struct packed {
    level_t level;
    logic [NODE_IDX_W-1:0] index;
  } node_tag_t;

  // Tag state in flops
  logic [LINES-1:0] valid_r;
  logic [LINES-1:0] dirty_r;
  node_tag_t [LINES-1:0] tag_r;
  logic [SETS-1:0][WAY_W-1:0] next_victim_r;

  // Stage 1 holds the accepted command, stage 2 the RAM read
  logic s1_valid_r;
  node_op_e s1_op_r;
  logic [JOB_W-1:0] s1_tag_r;
  node_tag_t s1_node_r;
  logic [2:0] s1_entry_r;
  mac_t s1_mac_r;
  tree_node_t s1_line_r;

  logic s2_valid_r;
  node_op_e s2_op_r;
  logic [JOB_W-1:0] s2_tag_r;
  node_tag_t s2_node_r;
  logic s2_hit_r;
  logic s2_victim_r;
  node_tag_t s2_victim_tag_r;
  logic [LINE_W-1:0] s2_line_idx_r;
  logic [2:0] s2_entry_r;
  mac_t s2_mac_r;
  tree_node_t s2_line_r;

  // Accept while the RAM is free next cycle
  assign o_cmd_ready = !(s1_valid_r && (s1_op_r inside {NODE_WRITE, NODE_FILL}));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_cmd_valid && o_cmd_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cmd_valid && o_cmd_ready) begin
      s1_op_r <= i_cmd_op;
      s1_tag_r <= i_cmd_tag;
      s1_node_r <= '{level: i_cmd_level, index: i_cmd_index};
      s1_entry_r <= i_cmd_entry;
      s1_mac_r <= i_cmd_mac;
      s1_line_r <= i_cmd_node;
    end
  end

  // Tag compare
  logic [SET_W-1:0] s1_set;
  logic [WAYS-1:0] s1_way_hit;
  logic s1_hit;
  logic [WAY_W-1:0] s1_hit_way;
  logic [WAYS-1:0] s1_way_free;
  logic s1_any_free;
  logic [WAY_W-1:0] s1_free_way;
  logic [WAY_W-1:0] s1_fill_way;
  logic [LINE_W-1:0] s1_line_idx;
  logic s1_victim;
  node_tag_t [WAYS-1:0] s1_set_tag;
  node_tag_t s1_victim_tag;

  assign s1_set = s1_node_r.index[SET_W-1:0] ^ SET_W'(s1_node_r.level);

  always_comb begin
    s1_hit = 1'b0;
    s1_hit_way = '0;
    s1_any_free = 1'b0;
    s1_free_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      s1_set_tag[w]  = tag_r[LINE_W'(s1_set*WAYS+w)];
      s1_way_hit[w]  = valid_r[LINE_W'(s1_set*WAYS+w)] && (s1_set_tag[w] == s1_node_r);
      s1_way_free[w] = !valid_r[LINE_W'(s1_set*WAYS+w)];
      if (s1_way_hit[w]) begin
        s1_hit = 1'b1;
        s1_hit_way = WAY_W'(w);
      end
      if (s1_way_free[w]) begin
        s1_any_free = 1'b1;
        s1_free_way = WAY_W'(w);
      end
    end
  end

  assign s1_fill_way = s1_any_free ? s1_free_way : next_victim_r[s1_set];

  // Take the victim's tag from the set read for the compare, so the fill way
  // only picks one of its ways
  assign s1_victim_tag = (s1_op_r == NODE_FLUSH) ? tag_r[LINE_W'(s1_node_r.index)] : s1_set_tag[s1_fill_way];

  // Pick the line for each operation
  always_comb begin
    s1_line_idx = LINE_W'(s1_set * WAYS + s1_hit_way);
    s1_victim   = 1'b0;
    case (s1_op_r)
      NODE_FILL: begin
        s1_line_idx = LINE_W'(s1_set * WAYS + s1_fill_way);
        s1_victim   = valid_r[s1_line_idx] && dirty_r[s1_line_idx];
      end
      NODE_FLUSH: begin
        s1_line_idx = LINE_W'(s1_node_r.index);
        s1_victim   = valid_r[s1_line_idx] && dirty_r[s1_line_idx];
      end
      default: ;
    endcase
  end

  // Region drop, compared a cycle after the swept set's tags are read
  // Reading the tags of a set and comparing them with the region did not fit
  // in one cycle. A way that a fill takes in the read cycle is skipped,
  // because fills during the sweep only bring nodes outside the region.
  logic drop_valid_r;
  logic [SET_W-1:0] drop_set_r;
  node_tag_t [WAYS-1:0] drop_tag_r;
  logic [WAYS-1:0] drop_filled_r;
  logic [WAYS-1:0] drop_inside;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_valid_r <= 1'b0;
    end else begin
      drop_valid_r <= i_drop_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_drop_valid) begin
      drop_set_r <= i_drop_set;
      for (int w = 0; w < WAYS; w++) begin
        drop_tag_r[w] <= tag_r[LINE_W'(i_drop_set*WAYS+w)];
        drop_filled_r[w] <= s1_valid_r && (s1_op_r == NODE_FILL) && (s1_set == i_drop_set) &&
            (s1_fill_way == WAY_W'(w));
      end
    end
  end

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      drop_inside[w] = !drop_filled_r[w] &&
          span_inside(i_span, drop_tag_r[w].level, page_idx_t'(drop_tag_r[w].index));
    end
  end

  // RAM port
  logic ram_en;
  logic ram_we;
  logic [LINE_W-1:0] ram_addr;
  line_t ram_wdata;
  line_t ram_rdata;
  tree_node_t s2_modified;

  always_comb begin
    s2_modified = ram_rdata;
    s2_modified.entry[s2_entry_r] = mac_to_lanes(s2_mac_r);
  end

  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = s1_line_idx;
    ram_wdata = s1_line_r;
    if (s2_valid_r && (s2_op_r == NODE_WRITE) && s2_hit_r) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = s2_line_idx_r;
      ram_wdata = s2_modified;
    end else if (s2_valid_r && (s2_op_r == NODE_FILL) && s2_victim_r) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = s2_line_idx_r;
      ram_wdata = s2_line_r;
    end else if (s1_valid_r) begin
      case (s1_op_r)
        NODE_LOOKUP, NODE_WRITE: ram_en = s1_hit;
        NODE_FILL: begin
          ram_en = 1'b1;
          ram_we = !s1_victim;
        end
        NODE_FLUSH: ram_en = s1_victim;
        default: ;
      endcase
    end
  end

  ume_ram_1p #(
      .DEPTH(LINES),
      .WIDTH(LINE_BITS)
  ) u_data (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Stage 2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_op_r <= s1_op_r;
      s2_tag_r <= s1_tag_r;
      s2_node_r <= s1_node_r;
      s2_hit_r <= s1_hit;
      s2_victim_r <= s1_victim;
      s2_victim_tag_r <= s1_victim_tag;
      s2_line_idx_r <= s1_line_idx;
      s2_entry_r <= s1_entry_r;
      s2_mac_r <= s1_mac_r;
      s2_line_r <= s1_line_r;
    end
  end

  // Tag state updates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      dirty_r <= '0;
      next_victim_r <= '0;
    end else begin
      // Drop inside nodes, clean or dirty, with no write-back
      if (drop_valid_r) begin
        for (int w = 0; w < WAYS; w++) begin
          if (drop_inside[w]) begin
            valid_r[LINE_W'(drop_set_r*WAYS+w)] <= 1'b0;
            dirty_r[LINE_W'(drop_set_r*WAYS+w)] <= 1'b0;
          end
        end
      end

      // Operations of stage 1 take the line when both meet
      if (s1_valid_r) begin
        case (s1_op_r)
          NODE_WRITE: begin
            if (s1_hit) begin
              dirty_r[s1_line_idx] <= 1'b1;
            end
          end
          NODE_FILL: begin
            valid_r[s1_line_idx] <= 1'b1;
            dirty_r[s1_line_idx] <= 1'b0;
            if (!s1_any_free) begin
              next_victim_r[s1_set] <= next_victim_r[s1_set] + 1'b1;
            end
          end
          NODE_FLUSH: dirty_r[s1_line_idx] <= 1'b0;
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && (s1_op_r == NODE_FILL)) begin
      tag_r[s1_line_idx] <= s1_node_r;
    end
  end

  // Responses
  assign o_rsp_valid = s2_valid_r;
  assign o_rsp_op = s2_op_r;
  assign o_rsp_tag = s2_tag_r;
  assign o_rsp_level = s2_node_r.level;
  assign o_rsp_index = s2_node_r.index;
  assign o_rsp_hit = s2_hit_r;
  assign o_rsp_node = (s2_op_r == NODE_WRITE) ? s2_modified : ram_rdata;
  assign o_rsp_victim = s2_victim_r;
  assign o_rsp_victim_level = s2_victim_tag_r.level;
  assign o_rsp_victim_index = s2_victim_tag_r.index;
  assign o_busy = s1_valid_r || s2_valid_r || drop_valid_r;

  // Invariants
  property p_fill_is_new;
    @(posedge i_clk) disable iff (!i_rst_n) (s1_valid_r && (s1_op_r == NODE_FILL)) |-> !s1_hit;
  endproperty
  a_fill_is_new :
  assert property (p_fill_is_new);

  property p_no_accept_after_write;
    @(posedge i_clk) disable iff (!i_rst_n)
      (s1_valid_r && (s1_op_r inside {NODE_WRITE, NODE_FILL})) |-> !o_cmd_ready;
  endproperty
  a_no_accept_after_write :
  assert property (p_no_accept_after_write);

  property p_flush_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_cmd_valid && (i_cmd_op == NODE_FLUSH)) |-> (i_cmd_index < NODE_IDX_W'(LINES));
  endproperty
  a_flush_in_range :
  assert property (p_flush_in_range);

endmodule
