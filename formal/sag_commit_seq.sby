[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL --top sag_commit_seq_fv sag_pkg.sv sag_commit_seq.sv sag_commit_seq_fv.sv
prep -top sag_commit_seq_fv

[files]
../rtl/sag_pkg.sv
../rtl/sag_commit_seq.sv
sag_commit_seq_fv.sv
