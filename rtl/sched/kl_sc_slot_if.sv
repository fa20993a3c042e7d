// Slot permit and charges between the slot planner, the energy governor and the emission monitor
interface kl_sc_slot_if;
  import kl_sc_pkg::*;

  // A slot of the walk strobes at the coming edge, with its own region and, when its landing
  // window reaches a segment before or after with another region, that one as well
  logic                slot;
  logic [REGION_W-1:0] region;
  logic [REGION_W-1:0] region_other;
  logic                two_regions;

  // Credits allow the slot, judged on the credits before the coming edge
  logic                permit;

  // The slot fires at the coming edge
  logic                fired;

  // An unexpected emission is detected at the coming edge
  logic                unexpected;

  modport planner(
      output slot, output region, output region_other, output two_regions, input permit,
      output fired
  );
  modport governor(
      input slot, input region, input region_other, input two_regions, output permit,
      input fired, input unexpected
  );
  modport emit(input fired, output unexpected);
  modport tracker(input unexpected);
endinterface
