#!/usr/bin/env bash
# Gate-level check of the reduced netlists of both blocks: for each, reset from
# an unknown state in Icarus and a scoreboard test in Verilator
# NBF_GLS_STEPS="reset" runs the first alone and NBF_GLS_BLOCKS="rx" or "tx" one
# block alone, which never counts as a pass.
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
nch=16
nbeam=2
nickname=nbf_${nch}x${nbeam}
syn_work=${NBF_SYN_WORK:-$root/build/syn}
out=${NBF_GLS_WORK:-$root/build/gls}
jobs=${JOBS:-2}
pdk=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref
netlist=$syn_work/results/ihp-sg13g2/$nickname/joined/nbf_top_joined.v
record=$syn_work/commit_$nickname.txt
tests=("clean_b2 4" "clean_b1 3")
steps=${NBF_GLS_STEPS:-reset scoreboard}
blocks=${NBF_GLS_BLOCKS:-rx tx}

# Transmit block
tx_nch=16
tx_nickname=nbf_tx_${tx_nch}
tx_netlist=$syn_work/results/ihp-sg13g2/$tx_nickname/joined/nbf_tx_top_joined.v
tx_record=$syn_work/commit_$tx_nickname.txt
tx_out=$out/tx
tx_tests=("normal_frame 2")

receive() {
  # Netlist from make synth-rx on the RTL of this commit
  if [[ ! -f $netlist || ! -f $record ]]; then
    echo "FAIL no netlist, run make synth-rx NBF_NCH=$nch NBF_NBEAM=$nbeam first"
    return 1
  fi
  synth_commit=$(head -1 "$record")
  if grep -q dirty "$record" || ! git diff --quiet "$synth_commit" -- rtl; then
    echo "FAIL netlist was built from other RTL than this work tree (commit $synth_commit)"
    return 1
  fi
  echo "netlist $netlist from commit $synth_commit"
  mkdir -p "$out"
  status=0

  if [[ " $steps " == *" reset "* ]]; then
    # Reset from an unknown state
    rc=0
    start=$SECONDS
    iverilog -g2012 -gno-specify -DSYNTHESIS -I rtl -s nbf_gls_reset -o "$out/reset.vvp" \
      rtl/nbf_pkg.sv rtl/nbf_sram_1p.sv rtl/nbf_sram_2p.sv dv/gls/nbf_sram_models.sv \
      "$pdk/sg13g2_stdcell/verilog/sg13g2_udp.v" "$pdk/sg13g2_stdcell/verilog/sg13g2_stdcell.v" \
      "$netlist" dv/gls/nbf_gls_reset.sv >"$out/iverilog.log" 2>&1 || rc=$?
    if [[ $rc -ne 0 ]]; then
      grep -v 'sorry: ifnone' "$out/iverilog.log" | tail -20
      echo "FAIL Icarus build"
      status=1
    else
      vvp -n "$out/reset.vvp" >"$out/reset.log" 2>&1 || rc=$?
      if [[ $rc -eq 0 ]] && grep -q '^TEST PASSED' "$out/reset.log"; then
        echo "PASS reset from X in $((SECONDS - start)) s (gate level, Icarus)"
      else
        echo "FAIL reset from X after $((SECONDS - start)) s rc=$rc log=$out/reset.log"
        status=1
      fi
      grep -E 'checks of the control|ID register' "$out/reset.log" || true
    fi
  fi

  if [[ " $steps " == *" scoreboard "* ]]; then
    # Netlist for Verilator
    # Verilator cannot read the PDK cell models, so Yosys rebuilds every cell
    # from its Liberty function and flattens the cells into their modules. The
    # leaf modules that synthesis mapped once stay modules of their own, and
    # Verilator compiles each of them once for all its instances.
    mapfile -t leaves < <(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' "$netlist" | grep -vx nbf_top)
    start=$SECONDS
    yosys -q -l "$out/netlist.log" -p "
      read_liberty -ignore_miss_func $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
      read_liberty -lib $(ls "$pdk"/sg13g2_sram/lib/RM_IHPSG13_*_typ_1p20V_25C.lib | tr '\n' ' ')
      read_verilog $netlist
      hierarchy -top nbf_top
      ${leaves[*]:+setattr -mod -set keep_hierarchy 1 ${leaves[*]}}
      flatten
      opt_clean -purge
      stat
      write_verilog -noattr $out/nbf_top_gates.v"
    echo "netlist for Verilator in $((SECONDS - start)) s, leaf modules: ${leaves[*]:-none}"
    {
      echo '`verilator_config'
      for leaf in "${leaves[@]}"; do
        echo "no_inline -module \"$leaf\""
      done
    } >"$out/leaves.vlt"

    # Scoreboard test
    # The C++ is compiled at -O0. On a gate netlist -O1 takes the compiler about
    # six times as long, and the tests run for seconds only.
    start=$SECONDS
    verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -j "$jobs" -CFLAGS -O0 \
      --output-split 20000 --timescale 1ns/1ps +incdir+rtl +incdir+dv/tb \
      -DNBF_GLS -DNBF_TB_NCH=$nch -DNBF_TB_NBEAM=$nbeam "$out/leaves.vlt" \
      rtl/nbf_pkg.sv rtl/nbf_sram_1p.sv rtl/nbf_sram_2p.sv dv/gls/nbf_sram_models.sv \
      "$out/nbf_top_gates.v" -f dv/tb/tb.f --top-module nbf_tb \
      -Mdir "$out/verilator" -o Vnbf_tb >"$out/verilator.log" 2>&1 ||
      { tail -40 "$out/verilator.log"; echo "FAIL Verilator build"; return 1; }
    echo "Verilator build in $((SECONDS - start)) s"

    for entry in "${tests[@]}"; do
      read -r name seed <<<"$entry"
      log=$out/${name}_$seed.log
      rc=0
      start=$SECONDS
      (cd "$out" && ./verilator/Vnbf_tb +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" \
        +verilator+rand+reset+2) >"$log" 2>&1 || rc=$?
      if [[ $rc -eq 0 ]] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED' "$log"; then
        echo "PASS $name $seed in $((SECONDS - start)) s (gate level, Verilator)"
      else
        echo "FAIL $name $seed after $((SECONDS - start)) s rc=$rc log=$log"
        status=1
      fi
    done
  fi
  return $status
}

transmit() {
  # Netlist from make synth-tx on the RTL of this commit
  if [[ ! -f $tx_netlist || ! -f $tx_record ]]; then
    echo "FAIL no transmit netlist, run make synth-tx NBF_NCH=$tx_nch first"
    return 1
  fi
  synth_commit=$(head -1 "$tx_record")
  if grep -q dirty "$tx_record" || ! git diff --quiet "$synth_commit" -- rtl; then
    echo "FAIL transmit netlist was built from other RTL than this work tree (commit $synth_commit)"
    return 1
  fi
  echo "transmit netlist $tx_netlist from commit $synth_commit"
  mkdir -p "$tx_out"
  status=0

  if [[ " $steps " == *" reset "* ]]; then
    # Reset from an unknown state
    rc=0
    start=$SECONDS
    iverilog -g2012 -gno-specify -DSYNTHESIS -s nbf_gls_tx_reset -o "$tx_out/reset.vvp" \
      "$pdk/sg13g2_stdcell/verilog/sg13g2_udp.v" "$pdk/sg13g2_stdcell/verilog/sg13g2_stdcell.v" \
      "$tx_netlist" dv/gls/nbf_gls_tx_reset.sv >"$tx_out/iverilog.log" 2>&1 || rc=$?
    if [[ $rc -ne 0 ]]; then
      grep -v 'sorry: ifnone' "$tx_out/iverilog.log" | tail -20
      echo "FAIL transmit Icarus build"
      status=1
    else
      vvp -n "$tx_out/reset.vvp" >"$tx_out/reset.log" 2>&1 || rc=$?
      if [[ $rc -eq 0 ]] && grep -q '^TEST PASSED' "$tx_out/reset.log"; then
        echo "PASS transmit reset from X in $((SECONDS - start)) s (gate level, Icarus)"
      else
        echo "FAIL transmit reset from X after $((SECONDS - start)) s rc=$rc log=$tx_out/reset.log"
        status=1
      fi
      grep -E 'checks of every output|checks of the pulser|after the release|ID register' "$tx_out/reset.log" || true
    fi
  fi

  if [[ " $steps " == *" scoreboard "* ]]; then
    # Netlist for Verilator, every cell rebuilt from its Liberty function and
    # flattened. The transmit netlist has no leaf modules.
    start=$SECONDS
    yosys -q -l "$tx_out/netlist.log" -p "
      read_liberty -ignore_miss_func $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
      read_verilog $tx_netlist
      hierarchy -top nbf_tx_top
      flatten
      opt_clean -purge
      stat
      write_verilog -noattr $tx_out/nbf_tx_top_gates.v"
    echo "transmit netlist for Verilator in $((SECONDS - start)) s"

    # Scoreboard test, every element compared in every cycle
    start=$SECONDS
    verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -j "$jobs" -CFLAGS -O0 \
      --output-split 20000 --timescale 1ns/1ps +incdir+rtl +incdir+dv/txtb \
      -DNBF_GLS -DNBF_TXTB_NCH=$tx_nch rtl/nbf_tx_pkg.sv "$tx_out/nbf_tx_top_gates.v" \
      -f dv/txtb/tb.f --top-module nbf_txtb \
      -Mdir "$tx_out/verilator" -o Vnbf_txtb >"$tx_out/verilator.log" 2>&1 ||
      { tail -40 "$tx_out/verilator.log"; echo "FAIL transmit Verilator build"; return 1; }
    echo "transmit Verilator build in $((SECONDS - start)) s"

    for entry in "${tx_tests[@]}"; do
      read -r name seed <<<"$entry"
      log=$tx_out/${name}_$seed.log
      rc=0
      start=$SECONDS
      (cd "$tx_out" && ./verilator/Vnbf_txtb +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" \
        +verilator+rand+reset+2) >"$log" 2>&1 || rc=$?
      if [[ $rc -eq 0 ]] && grep -q '^TEST PASSED' "$log" && ! grep -q '^TEST FAILED' "$log"; then
        echo "PASS transmit $name $seed in $((SECONDS - start)) s (gate level, Verilator)"
      else
        echo "FAIL transmit $name $seed after $((SECONDS - start)) s rc=$rc log=$log"
        status=1
      fi
      grep -E 'scoreboard:' "$log" || true
    done
  fi
  return $status
}

# Each block runs as a job of its own, so set -e still stops it at its first
# failing command and a failed block does not keep the other from running
overall=0
for block in rx tx; do
  if [[ " $blocks " != *" $block "* ]]; then
    echo "NOT RUN $block"
    overall=1
    continue
  fi
  if [[ $block == rx ]]; then
    receive &
  else
    transmit &
  fi
  wait $! || overall=1
done

# A run without both checks is no pass
for step in reset scoreboard; do
  if [[ " $steps " != *" $step "* ]]; then
    echo "NOT RUN $step"
    overall=1
  fi
done

exit $overall
