-f formal/sva/risk_sva.f
-f formal/sva/host_sva.f
