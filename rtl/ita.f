rtl/pkg/ita_pkg.sv
-f rtl/common.f
-f rtl/ingress/ingress.f
-f rtl/parser/parser.f
-f rtl/lookup/lookup.f
-f rtl/acl/acl.f
-f rtl/resolver/resolver.f
-f rtl/buffer/buffer.f
-f rtl/queue/queue.f
-f rtl/replicator/replicator.f
-f rtl/egress/egress.f
-f rtl/control/control.f
-f rtl/observe/observe.f
rtl/top/ita_switch_top.sv
