# Flow processor stimulus

Stimulus files of the flow testbench's `file_stim` test, in its file format
(`W`, `R`, `D`, `E` and `I` items). They are written by
`python3 dv/flowtb/flow_numpy.py gen`, which also gives the output beats the
files must produce:

| File | Command |
| --- | --- |
| `stim_mixed.txt` | `gen --seed 7 --kind mixed --nbeam 4` |
| `stim_flow2.txt` | `gen --seed 8 --kind flow --nbeam 2` |
