[tasks]
users
once
order
age
bound
cover

[options]
~cover: mode bmc
cover: mode cover
users: depth 12
once: depth 11
order: depth 10
age: depth 17
bound: depth 17
cover: depth 13

[engines]
~cover: abc bmc3
cover: smtbmc yices

[script]
users: read_slang -D FORMAL --top fdsp_l1d_core_formal -G CHECK_ONCE=0 -G CHECK_ORDER=0 -G CHECK_AGE=0 -G CHECK_BOUND=0 -F formal/fdsp_l1d_core_formal.f
once: read_slang -D FORMAL --top fdsp_l1d_core_formal -G CHECK_USERS=0 -G CHECK_ORDER=0 -G CHECK_AGE=0 -G CHECK_BOUND=0 -F formal/fdsp_l1d_core_formal.f
order: read_slang -D FORMAL --top fdsp_l1d_core_formal -G CHECK_USERS=0 -G CHECK_ONCE=0 -G CHECK_AGE=0 -G CHECK_BOUND=0 -F formal/fdsp_l1d_core_formal.f
age: read_slang -D FORMAL --top fdsp_l1d_core_formal -G CHECK_USERS=0 -G CHECK_ONCE=0 -G CHECK_ORDER=0 -G CHECK_BOUND=0 -F formal/fdsp_l1d_core_formal.f
bound: read_slang -D FORMAL --top fdsp_l1d_core_formal -G CHECK_USERS=0 -G CHECK_ONCE=0 -G CHECK_ORDER=0 -G CHECK_AGE=0 -F formal/fdsp_l1d_core_formal.f
cover: read_slang -D FORMAL --top fdsp_l1d_core_formal -G CHECK_USERS=0 -G CHECK_ONCE=0 -G CHECK_ORDER=0 -G CHECK_AGE=0 -G CHECK_BOUND=0 -G COVER=1 -F formal/fdsp_l1d_core_formal.f
prep -top fdsp_l1d_core_formal

[files]
rtl ../rtl
formal ../formal
