// Downstream channel test helpers

package tb_dn_channels_pkg;
  import ume_pkg::*;

  // The testbench masters name themselves and their tag in line address
  // bits above every channel bit, so a transaction seen on a port can be
  // traced back to its request without looking inside the design. Tags
  // stay below 64 so that a 2^23-page window holds every tag of a region.
  localparam int unsigned SOURCE_LSB = 20;
  localparam int unsigned SOURCE_W = 3;
  localparam int unsigned TAG_LSB = 23;
  localparam int unsigned TAG_W = 6;
  localparam int unsigned REGION_LSB = TAG_LSB + TAG_W;
  localparam int unsigned REGION_W = LINE_ADDR_W - REGION_LSB;

  // Channel of a byte address, from the granule's three address bits
  function automatic bit channel_of(input logic [ADDR_W-1:0] addr, input chan_setting_t setting);
    int unsigned g;
    if (!setting.two) return 1'b0;
    g = 7 + int'(setting.granule);
    return addr[g] ^ addr[g+8] ^ addr[g+16];
  endfunction

  function automatic bit line_channel_of(input line_addr_t line, input chan_setting_t setting);
    return channel_of({line, {LINE_OFS_W{1'b0}}}, setting);
  endfunction

  function automatic int unsigned source_of(input line_addr_t line);
    return int'(line[SOURCE_LSB+:SOURCE_W]);
  endfunction

  function automatic logic [JOB_W-1:0] tag_of(input line_addr_t line);
    return JOB_W'(line[TAG_LSB+:TAG_W]);
  endfunction

  // Read data and response of every line, the same on both ports
  function automatic logic [DATA_W-1:0] read_beat(input line_addr_t line, input bit beat);
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W / 32; i++) begin
      value[32*i+:32] = line[31:0] * 32'h9E37_79B1 ^ (32'(i) << 24) ^ (beat ? 32'h5A5A_0000 : 0) ^
          32'(line[LINE_ADDR_W-1:32]);
    end
    return value;
  endfunction

  function automatic axi_resp_e read_resp(input line_addr_t line, input bit beat);
    return ((line[7:0] + 8'(beat) * 8'd5) % 17 == 0) ? RESP_SLVERR : RESP_OKAY;
  endfunction

  // Writes that the lock answers without going downstream
  function automatic bit guarded(input line_addr_t line, input cfg_t cfg);
    logic [PAGE_ADDR_W-1:0] page;
    page = line[LINE_ADDR_W-1:PAGE_OFS_W-LINE_OFS_W];
    if (cfg.win_pages == '0) return 1'b0;
    return (page >= cfg.win_base && page < cfg.win_base + PAGE_ADDR_W'(cfg.win_pages)) ||
        (page >= cfg.meta_base && page < cfg.meta_base + PAGE_ADDR_W'(META_SPAN >> PAGE_OFS_W));
  endfunction

endpackage
