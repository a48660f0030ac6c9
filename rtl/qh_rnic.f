-f rtl/common/common.f
-f rtl/host/host.f
-f rtl/ctx/ctx.f
-f rtl/sq/sq.f
-f rtl/tx/tx.f
-f rtl/link/link.f
-f rtl/rx/rx.f
-f rtl/tpt/tpt.f
-f rtl/place/place.f
-f rtl/reseq/reseq.f
-f rtl/rel/rel.f
-f rtl/cq/cq.f
-f rtl/resp/resp.f
rtl/top/qh_rnic.sv
