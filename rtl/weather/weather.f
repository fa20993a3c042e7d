rtl/weather/kl_cand_store.sv
rtl/weather/kl_fog_rain.sv
rtl/weather/kl_slot_select.sv
rtl/weather/kl_weather.sv
