// Accepted events from ingest to the accumulator
interface kl_evt_if;
  import kl_pkg::*;

  logic [LANES-1:0]                valid;
  logic [LANES-1:0][BIN_W-1:0]     bin;
  logic [LANES-1:0]                bank;
  logic [LANES-1:0]                ready;
  logic [BANKS-1:0]                pipe_busy;
  logic                            init_done;

  modport src(output valid, output bin, output bank, input ready, input init_done);
  modport dst(
      input valid, input bin, input bank, output ready, output pipe_busy,
      output init_done
  );
  modport mon(
      input valid, input bin, input bank, input ready, input pipe_busy,
      input init_done
  );
endinterface
