// Classified pixel results, in pixel order, from the classifier to the formatter
interface kl_pixrec_if;
  import kl_pkg::*;

  logic          valid;
  logic          ready;
  kl_pixel_rec_t rec;

  modport src(output valid, output rec, input ready);
  modport dst(input valid, input rec, output ready);
endinterface
