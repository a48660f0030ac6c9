rtl/place/qh_place_ring.sv
rtl/place/qh_place_rd_share.sv
rtl/place/qh_place.sv
