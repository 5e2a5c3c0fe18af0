// Walker age proof sizes

package walker_age_pkg;
  localparam int unsigned AGE_SLOTS = 2;
  localparam int unsigned AGE_LEVELS = 2;
  localparam int unsigned AGE_MSHRS = 2 * AGE_LEVELS;
  localparam int unsigned AGE_TAGS = 2;
  localparam int unsigned AGE_W = 12;
  localparam bit AGE_UPDATE = `WALK_AGE_UPDATE;
endpackage
