# Sourced by the synthesis scripts. Sets libs (slow-corner RVT cells, sequential first),
# seq_lib, logic_libs, fast_libs (fast-corner RVT cells) and macro_libs.

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
lib_names=(
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
)
macro_names=(fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64)

# The gzipped Liberty files are unpacked outside the repository because yosys reads them plain.
lib_cache=/tmp/cct_asap7_rvt_ss
mkdir -p "$lib_cache"
libs=()
for name in "${lib_names[@]}"; do
  src=$lib_dir/$name
  [ -f "$src" ] || { echo "synth: missing $src" >&2; exit 1; }
  dst=$lib_cache/${name%.gz}
  if [ ! -s "$dst" ] || [ "$src" -nt "$dst" ]; then
    tmp=$(mktemp "$dst.XXXXXX")
    if [[ $name == *.gz ]]; then
      gzip -dc "$src" >"$tmp"
    else
      cp "$src" "$tmp"
    fi
    mv "$tmp" "$dst"
  fi
  libs+=("$dst")
done
seq_lib=${libs[0]}
logic_libs=("${libs[@]:1}")

# OpenSTA reads the fast corner gzipped, as the layout flow does.
fast_libs=()
for name in "${lib_names[@]}"; do
  src=$lib_dir/${name/_SS_/_FF_}
  [ -f "$src" ] || { echo "synth: missing $src" >&2; exit 1; }
  fast_libs+=("$src")
done

macro_libs=()
for name in "${macro_names[@]}"; do
  src=$lib_dir/$name.lib
  [ -f "$src" ] || { echo "synth: missing $src" >&2; exit 1; }
  macro_libs+=("$src")
done
