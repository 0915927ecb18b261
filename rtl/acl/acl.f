rtl/acl/ita_acl_pkg.sv
rtl/acl/ita_acl_key.sv
rtl/acl/ita_acl_prio.sv
rtl/acl/ita_acl_direct.sv
rtl/acl/ita_acl_match.sv
rtl/acl/ita_acl_update.sv
rtl/acl/ita_acl.sv
