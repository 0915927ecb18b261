rtl/resolver/ita_res_pkg.sv
rtl/resolver/ita_action_resolver.sv
