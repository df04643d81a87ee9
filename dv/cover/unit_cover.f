// Cover points bound into units, for unit and chip benches
dv/cover/nbk_link_cover.sv
dv/cover/nbk_router_cover.sv
dv/cover/nbk_matcher_cover.sv
dv/cover/nbk_buffer_cover.sv
dv/cover/nbk_timing_cover.sv
dv/cover/nbk_fine_cover.sv
dv/cover/nbk_builder_cover.sv
