// Hand-over of a nibble's error map to the formatter.
interface ulm_map_if;
  import ulm_pkg::*;

  logic req;                 // pulse
  logic [NTAG_W-1:0] tag;
  logic ack;                 // pulse, map valid; the error manager's copy is freed
  ulm_map_t map;
  logic [NUM_MAPS-1:0] held; // a slot holds a nibble of the tag whose map is not yet requested

  modport fmt(output req, output tag, input ack, input map, output held);
  modport em(input req, input tag, output ack, output map, input held);
endinterface
