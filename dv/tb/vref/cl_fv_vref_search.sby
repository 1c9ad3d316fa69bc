[options]
mode bmc
depth 32
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS @DEFINES@ -f files.f --top cl_fv_vref_search
prep -top cl_fv_vref_search

[files]
files.f
