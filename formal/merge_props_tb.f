-f dv/merge/nbk_merge_tb.f
-f formal/props.f
