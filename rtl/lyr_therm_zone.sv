// ============================================================================
// lyr_therm_zone.sv : zone temperature and throttle ceiling
// ============================================================================

module lyr_therm_zone
  import lyr_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     us_tick,
    input logic                     snap,
    input logic                     eval,
    input logic   [NUM_SENSORS-1:0] member,
    input temp_t  [NUM_SENSORS-1:0] code,
    input logic   [NUM_SENSORS-1:0] stale,
    input temp_t                    thresh,
    input temp_t                    hyst,
    input logic   [           15:0] step_us,
    input logic   [            3:0] step_codes,
    input fcode_t                   floor,
    input fcode_t                   base,

    output temp_t  temp,
    output logic   zone_stale,
    output logic   throttling,
    output fcode_t ceiling,
    output fcode_t entry_ceiling,
    output logic   ev_stale,
    output logic   ev_throttle,
    output logic   ev_release
);

  localparam int unsigned STEP_W = 16;

  typedef enum logic [1:0] {
    DIR_NONE = 2'd0,
    DIR_FALL = 2'd1,
    DIR_RISE = 2'd2
  } dir_e;

  // ==========================================================================
  // Snapshot at the µs tick
  // ==========================================================================
  logic  [NUM_SENSORS-1:0] fresh;
  logic                    mapped;
  logic                    any_fresh;
  temp_t [NUM_SENSORS-1:0] masked;

  assign fresh     = member & ~stale;
  assign mapped    = |member;
  assign any_fresh = |fresh;

  always_comb begin
    for (int s = 0; s < NUM_SENSORS; s++) begin
      masked[s] = fresh[s] ? code[s] : '0;
    end
  end

  // Compare tree, two levels per stage
  localparam int unsigned PARTS = NUM_SENSORS / 4;

  function automatic temp_t max_temp(input temp_t a, input temp_t b);
    return (a > b) ? a : b;
  endfunction

  temp_t [NUM_SENSORS/2-1:0] tree_l1;
  temp_t [        PARTS-1:0] tree_l2;

  always_comb begin
    for (int i = 0; i < NUM_SENSORS / 2; i++) begin
      tree_l1[i] = max_temp(masked[2*i], masked[2*i+1]);
    end
    for (int i = 0; i < PARTS; i++) begin
      tree_l2[i] = max_temp(tree_l1[2*i], tree_l1[2*i+1]);
    end
  end

  temp_t [PARTS-1:0] part_q;
  logic              part_fresh_q;
  logic              part_mapped_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_q        <= '0;
      part_fresh_q  <= 1'b0;
      part_mapped_q <= 1'b0;
    end else if (us_tick) begin
      part_q        <= tree_l2;
      part_fresh_q  <= any_fresh;
      part_mapped_q <= mapped;
    end
  end

  temp_t tree_max;

  assign tree_max = max_temp(max_temp(part_q[0], part_q[1]), max_temp(part_q[2], part_q[3]));

  temp_t temp_q;
  logic  stale_q;
  logic  mapped_q;
  logic  stale_rise_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      temp_q       <= '0;
      stale_q      <= 1'b0;
      mapped_q     <= 1'b0;
      stale_rise_q <= 1'b0;
    end else if (snap) begin
      if (part_fresh_q) begin
        temp_q <= tree_max;
      end
      stale_q      <= part_mapped_q && !part_fresh_q;
      mapped_q     <= part_mapped_q;
      stale_rise_q <= part_mapped_q && !part_fresh_q && !stale_q;
    end
  end

  // ==========================================================================
  // Decisions, one cycle ahead of the evaluation
  // ==========================================================================
  logic                active_q;
  fcode_t              ceiling_q;
  logic   [STEP_W-1:0] count_q;
  dir_e                dir_q;
  logic                stale_hold_q;
  logic   [STEP_W-1:0] step_len;
  fcode_t              step_size;
  logic   [ FCODE_W:0] rise_sum;

  assign step_len  = (step_us == '0) ? STEP_W'(1) : step_us;
  assign step_size = (step_codes == '0) ? FCODE_W'(1) : FCODE_W'(step_codes);
  assign rise_sum  = {1'b0, ceiling_q} + {1'b0, step_size};

  // The compares are made in the snapshot cycle and registered, which keeps
  // them off the event select. The thresholds and step settings cannot move
  // between snapshot and evaluation, because a commit lands only at a µs tick.
  temp_t temp_next;
  logic  hot;
  logic  cool;
  logic  step_due;
  logic  hot_q;
  logic  cool_q;
  logic  step_due_q;
  logic  rise_release_q;

  assign temp_next = part_fresh_q ? tree_max : temp_q;
  assign hot       = (temp_next > thresh);
  assign cool      = (({1'b0, temp_next} + {1'b0, hyst}) < {1'b0, thresh});

  // Step due in either direction
  logic due_same;
  logic due_restart;

  assign due_same    = ((count_q + 1'b1) >= step_len);
  assign due_restart = (step_len == STEP_W'(1));
  assign step_due    = (dir_q == (hot ? DIR_FALL : DIR_RISE)) ? due_same : due_restart;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hot_q          <= 1'b0;
      cool_q         <= 1'b0;
      step_due_q     <= 1'b0;
      rise_release_q <= 1'b0;
    end else if (snap) begin
      hot_q          <= hot;
      cool_q         <= cool;
      step_due_q     <= step_due;
      rise_release_q <= rise_sum[FCODE_W];
    end
  end

  // ==========================================================================
  // Evaluation, two cycles after the tick
  // ==========================================================================
  fcode_t entry_value;
  fcode_t fall_value;
  fcode_t rise_value;
  fcode_t held_value;

  function automatic fcode_t sub_floor(input fcode_t a, input fcode_t b, input fcode_t low);
    fcode_t diff;
    diff = (a > b) ? a - b : '0;
    return max_fcode(diff, low);
  endfunction

  assign entry_value = sub_floor(base, step_size, floor);
  assign fall_value  = sub_floor(ceiling_q, step_size, floor);
  assign rise_value  = max_fcode(rise_sum[FCODE_W-1:0], floor);
  assign held_value  = max_fcode(ceiling_q, floor);

  // Next state
  logic                active_next;
  logic                stale_hold_next;
  fcode_t              ceiling_next;
  logic   [STEP_W-1:0] count_next;
  dir_e                dir_next;
  logic   [STEP_W-1:0] count_step;
  dir_e                dir_step;
  logic                entry_next;
  logic                release_next;

  assign dir_step   = hot_q ? DIR_FALL : DIR_RISE;
  assign count_step = (dir_q == dir_step) ? count_q + 1'b1 : STEP_W'(1);

  always_comb begin
    active_next     = active_q;
    ceiling_next    = ceiling_q;
    count_next      = count_q;
    dir_next        = dir_q;
    stale_hold_next = stale_hold_q;
    entry_next      = 1'b0;
    release_next    = 1'b0;

    if (!active_q) begin
      if (mapped_q && stale_q) begin
        active_next     = 1'b1;
        ceiling_next    = floor;
        count_next      = '0;
        dir_next        = DIR_NONE;
        stale_hold_next = 1'b1;
        entry_next      = 1'b1;
      end else if (mapped_q && hot_q) begin
        active_next  = 1'b1;
        ceiling_next = entry_value;
        count_next   = '0;
        dir_next     = DIR_FALL;
        entry_next   = 1'b1;
      end
    end else if (!mapped_q) begin
      release_next = 1'b1;
    end else if (stale_q) begin
      ceiling_next    = floor;
      count_next      = '0;
      dir_next        = DIR_NONE;
      stale_hold_next = 1'b1;
    end else if (stale_hold_q && !hot_q) begin
      // A floor held for missing sensors ends once a sensor reports
      release_next = 1'b1;
    end else if (hot_q || cool_q) begin
      dir_next        = dir_step;
      stale_hold_next = 1'b0;
      if (step_due_q) begin
        count_next = '0;
        if (hot_q) begin
          ceiling_next = fall_value;
        end else if (rise_release_q) begin
          release_next = 1'b1;
        end else begin
          ceiling_next = rise_value;
        end
      end else begin
        count_next   = count_step;
        ceiling_next = held_value;
      end
    end else begin
      ceiling_next = held_value;
      count_next   = '0;
      dir_next     = DIR_NONE;
    end

    if (release_next) begin
      active_next     = 1'b0;
      ceiling_next    = FCODE_NONE;
      count_next      = '0;
      dir_next        = DIR_NONE;
      stale_hold_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      ceiling_q    <= FCODE_NONE;
      count_q      <= '0;
      dir_q        <= DIR_NONE;
      stale_hold_q <= 1'b0;
    end else if (eval) begin
      active_q     <= active_next;
      ceiling_q    <= ceiling_next;
      count_q      <= count_next;
      dir_q        <= dir_next;
      stale_hold_q <= stale_hold_next;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign temp          = temp_q;
  assign zone_stale    = stale_q;
  assign throttling    = active_q;
  assign ceiling       = ceiling_q;
  assign entry_ceiling = stale_q ? floor : entry_value;
  assign ev_stale      = eval && stale_rise_q;
  assign ev_throttle   = eval && entry_next;
  assign ev_release    = eval && release_next;

endmodule
