// ============================================================================
// lyr_plant_thermal.sv : zone thermal network and temperature sensors
// ============================================================================

module lyr_plant_thermal
  import lyr_pkg::*;
(
    input      logic                               clk,
    input      logic                               us_tick,
    input var  real                                zone_power_w[NUM_ZONES],
    output     logic [NUM_SENSORS-1:0][TEMP_W-1:0] therm_code,
    output     logic [NUM_SENSORS-1:0]             therm_valid,
    output var real                                zone_temp_c [NUM_ZONES]
);

  localparam real CODE_PER_DEGREE = 4.0;
  localparam real CODE_OFFSET_C = 40.0;
  localparam real CODE_MAX = real'((1 << TEMP_W) - 1);

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  real ambient_c;
  real rth_c_per_w  [  NUM_ZONES];
  real tau_us       [  NUM_ZONES];
  real heat_w       [  NUM_ZONES];
  real coupling;
  int  sensor_zone  [NUM_SENSORS];
  real sensor_offset[NUM_SENSORS];
  int  period_us;
  int  noise_codes;
  bit  force_en     [NUM_SENSORS];
  int  force_code   [NUM_SENSORS];
  bit  muted        [NUM_SENSORS];
  int  mute_left_us [NUM_SENSORS];

  // Two sensors per cluster zone, except cluster 7 which shares its second
  // slot with the uncore so that every zone is covered
  initial begin
    ambient_c   = 45.0;
    period_us   = 4;
    noise_codes = 0;
    coupling    = 0.0;
    for (int zone = 0; zone < NUM_ZONES; zone++) begin
      rth_c_per_w[zone] = (zone == ZONE_UNCORE) ? 2.0 : 1.2;
      tau_us[zone]      = 200.0;
      heat_w[zone]      = 0.0;
      zone_temp_c[zone] = ambient_c;
    end
    for (int sensor = 0; sensor < NUM_SENSORS; sensor++) begin
      sensor_zone[sensor]   = sensor / 2;
      sensor_offset[sensor] = (sensor % 2 == 0) ? 0.0 : -2.0;
      force_en[sensor]      = 1'b0;
      force_code[sensor]    = 0;
      muted[sensor]         = 1'b0;
      mute_left_us[sensor]  = 0;
    end
    sensor_zone[NUM_SENSORS-1]   = ZONE_UNCORE;
    sensor_offset[NUM_SENSORS-1] = 0.0;
  end

  // --------------------------------------------------------------------------
  // Test controls
  // --------------------------------------------------------------------------
  // A sensor silenced for a number of µs (0 keeps it silent until unmuted)
  task automatic mute_sensor(input int sensor, input int us = 0);
    muted[sensor]        = 1'b1;
    mute_left_us[sensor] = us;
  endtask

  task automatic unmute_sensor(input int sensor);
    muted[sensor]        = 1'b0;
    mute_left_us[sensor] = 0;
  endtask

  task automatic force_sensor(input int sensor, input int code);
    force_en[sensor]   = 1'b1;
    force_code[sensor] = code;
  endtask

  task automatic release_sensor(input int sensor);
    force_en[sensor] = 1'b0;
  endtask

  // Puts every zone at a temperature, as if it had settled there
  task automatic settle_zones(input real temp_c);
    for (int zone = 0; zone < NUM_ZONES; zone++) begin
      zone_temp_c[zone] = temp_c;
    end
  endtask

  // Sensor code of a temperature
  function automatic int code_of(input real temp_c);
    real code_value;
    code_value = (temp_c + CODE_OFFSET_C) * CODE_PER_DEGREE + 0.5;
    if (code_value < 0.0) begin
      code_value = 0.0;
    end
    if (code_value > CODE_MAX) begin
      code_value = CODE_MAX;
    end
    return $rtoi(code_value);
  endfunction

  // --------------------------------------------------------------------------
  // Zone network, stepped each microsecond
  // --------------------------------------------------------------------------
  // Every cluster zone is first order to ambient through its own resistance,
  // and is pulled toward the uncore zone by the coupling fraction.
  real target_c;

  always @(posedge clk) begin
    if (us_tick) begin
      for (int zone = 0; zone < NUM_ZONES; zone++) begin
        target_c = ambient_c + rth_c_per_w[zone] * (zone_power_w[zone] + heat_w[zone]);
        if (zone != ZONE_UNCORE) begin
          target_c += coupling * (zone_temp_c[ZONE_UNCORE] - ambient_c);
        end
        zone_temp_c[zone] <= zone_temp_c[zone] + (target_c - zone_temp_c[zone]) / tau_us[zone];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sensors, staggered by one microsecond per pair
  // --------------------------------------------------------------------------
  int us_count;
  int code_value;
  int valid_count[NUM_SENSORS];

  initial begin
    us_count = 0;
    for (int sensor = 0; sensor < NUM_SENSORS; sensor++) begin
      valid_count[sensor] = 0;
    end
  end

  always @(posedge clk) begin
    therm_valid <= '0;
    if (us_tick) begin
      us_count = us_count + 1;
      for (int sensor = 0; sensor < NUM_SENSORS; sensor++) begin
        if (mute_left_us[sensor] > 0) begin
          mute_left_us[sensor]--;
          if (mute_left_us[sensor] == 0) begin
            muted[sensor] = 1'b0;
          end
        end
        if ((us_count + sensor / 2) % period_us == 0 && !muted[sensor]) begin
          code_value = code_of(zone_temp_c[sensor_zone[sensor]] + sensor_offset[sensor]);
          if (noise_codes > 0) begin
            code_value += int'($urandom_range(2 * noise_codes)) - noise_codes;
          end
          if (code_value < 0) begin
            code_value = 0;
          end
          if (code_value > int'(CODE_MAX)) begin
            code_value = int'(CODE_MAX);
          end
          therm_code[sensor] <= force_en[sensor] ? TEMP_W'(force_code[sensor]) :
                                                   TEMP_W'(code_value);
          therm_valid[sensor] <= 1'b1;
          valid_count[sensor]++;
        end
      end
    end
  end

endmodule
