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
  int  sensor_zone  [NUM_SENSORS];
  real sensor_offset[NUM_SENSORS];
  int  period_us;
  bit  force_en     [NUM_SENSORS];
  int  force_code   [NUM_SENSORS];
  bit  muted        [NUM_SENSORS];

  // Two sensors per cluster zone, except cluster 7 which shares its second
  // slot with the uncore so that every zone is covered
  initial begin
    ambient_c = 45.0;
    period_us = 4;
    for (int zone = 0; zone < NUM_ZONES; zone++) begin
      rth_c_per_w[zone] = (zone == ZONE_UNCORE) ? 2.0 : 1.2;
      tau_us[zone]      = 200.0;
      zone_temp_c[zone] = ambient_c;
    end
    for (int sensor = 0; sensor < NUM_SENSORS; sensor++) begin
      sensor_zone[sensor]   = sensor / 2;
      sensor_offset[sensor] = (sensor % 2 == 0) ? 0.0 : -2.0;
      force_en[sensor]      = 1'b0;
      force_code[sensor]    = 0;
      muted[sensor]         = 1'b0;
    end
    sensor_zone[NUM_SENSORS-1]   = ZONE_UNCORE;
    sensor_offset[NUM_SENSORS-1] = 0.0;
  end

  // --------------------------------------------------------------------------
  // First-order zone network, stepped each microsecond
  // --------------------------------------------------------------------------
  real target_c;

  always @(posedge clk) begin
    if (us_tick) begin
      for (int zone = 0; zone < NUM_ZONES; zone++) begin
        target_c = ambient_c + rth_c_per_w[zone] * zone_power_w[zone];
        zone_temp_c[zone] <= zone_temp_c[zone] + (target_c - zone_temp_c[zone]) / tau_us[zone];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sensors, staggered by one microsecond per pair
  // --------------------------------------------------------------------------
  int  us_count;
  real code_value;

  initial us_count = 0;

  always @(posedge clk) begin
    therm_valid <= '0;
    if (us_tick) begin
      us_count = us_count + 1;
      for (int sensor = 0; sensor < NUM_SENSORS; sensor++) begin
        if ((us_count + sensor / 2) % period_us == 0 && !muted[sensor]) begin
          code_value = (zone_temp_c[sensor_zone[sensor]] + sensor_offset[sensor] + CODE_OFFSET_C) *
                       CODE_PER_DEGREE + 0.5;
          if (code_value < 0.0) begin
            code_value = 0.0;
          end
          if (code_value > CODE_MAX) begin
            code_value = CODE_MAX;
          end
          therm_code[sensor] <= force_en[sensor] ? TEMP_W'(force_code[sensor]) : TEMP_W'($rtoi(
              code_value
          ));
          therm_valid[sensor] <= 1'b1;
        end
      end
    end
  end

endmodule
