// sizes of the drain proof, read ahead of the RTL in one compilation unit so
// that the block's own include finds its guard set
`include "sk_irm_defs.vh"

`undef IRM_SLOT_W
`undef IRM_SLOTS
`define IRM_SLOT_W 2
`define IRM_SLOTS 4

`undef IRM_FETCH_W
`undef IRM_FETCHES
`define IRM_FETCH_W 1
`define IRM_FETCHES 2

`undef IRM_ENGINE_W
`undef IRM_ENGINES
`define IRM_ENGINE_W 1
`define IRM_ENGINES 2

// six is the least the buffer can hold, because post_space keeps room for
// six more postings
`undef IRM_PBUF_W
`undef IRM_PBUFS
`define IRM_PBUF_W 3
`define IRM_PBUFS 6
