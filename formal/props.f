+incdir+rtl/include
formal/nbk_merge_props.sv
formal/nbk_merge_props_bind.sv
formal/nbk_matcher_props.sv
formal/nbk_matcher_props_bind.sv
