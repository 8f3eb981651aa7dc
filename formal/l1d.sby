[tasks]
response
cover

[options]
response: mode bmc
response: depth 13
cover: mode cover
cover: depth 14

[engines]
response: abc bmc3
cover: smtbmc yices

[script]
response: read_slang -D FORMAL --top fdsp_l1d_formal -G CHECK_USERS=0 -G CHECK_ONCE=0 -G CHECK_AGE=0 -G CHECK_BOUND=0 -G EXTERNAL_ONLY=1 -F formal/fdsp_l1d_formal.f
cover: read_slang -D FORMAL --top fdsp_l1d_formal -G CHECK_USERS=0 -G CHECK_ONCE=0 -G CHECK_ORDER=0 -G CHECK_AGE=0 -G CHECK_BOUND=0 -G CHECK_RESPONSE=0 -G COVER_EXTERNAL=1 -G EXTERNAL_ONLY=1 -F formal/fdsp_l1d_formal.f
prep -top fdsp_l1d_formal

[files]
rtl ../rtl
formal ../formal
