// Cover point binding of the weather classifier
bind kl_weather kl_weather_cov #(
    .WEATHER_EN(WEATHER_EN)
) u_weather_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .entry_valid    (entry_valid),
    .entry_soft     (entry_soft),
    .entry_bin      (entry_bin),
    .probe_valid    (u_fog_rain.s1_valid),
    .probe_soft     (u_fog_rain.s1_soft),
    .probe_low      (u_fog_rain.s1_low),
    .probe_high     (u_fog_rain.s1_high),
    .fog_k          (proc.param.fog_k),
    .prev_valid     (proc.prev_valid),
    .rain_suppressed(stat.rain_suppressed),
    .launch         (u_slot_select.launch),
    .survive_count  (u_slot_select.survive_count)
);
