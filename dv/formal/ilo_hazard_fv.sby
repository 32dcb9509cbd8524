[tasks]
hold
release
waited
line

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS -f rtl/ilo_hbmc.f ilo_hazard_fv.sv --top ilo_hazard_fv
prep -top ilo_hazard_fv
hold: chformal -assert -remove ilo_hazard_fv/c:* ilo_hazard_fv/*haz_hold* %d
release: chformal -assert -remove ilo_hazard_fv/c:* ilo_hazard_fv/*haz_release* %d
waited: chformal -assert -remove ilo_hazard_fv/c:* ilo_hazard_fv/*haz_waited* %d
line: chformal -assert -remove ilo_hazard_fv/c:* ilo_hazard_fv/*_line %d

[files]
rtl ../../rtl
../../dv/formal/ilo_hazard_fv.sv
