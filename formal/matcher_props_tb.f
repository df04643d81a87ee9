-f dv/matcher/nbk_matcher_tb.f
-f formal/props.f
