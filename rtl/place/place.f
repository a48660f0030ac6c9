rtl/place/qh_place.sv
