# sourced by the build and sweep scripts
# Prints the slang options of the parameters NAME=VALUE given as arguments, one a line. slang
# takes VARIANT only as an item of variant_e, where Verilator takes it as a number.
slang_params() {
  local param
  for param in "$@"; do
    param=${param/#VARIANT=0/VARIANT=gzws_pkg::VARIANT_R}
    printf -- '-G%s\n' "${param/#VARIANT=1/VARIANT=gzws_pkg::VARIANT_C}"
  done
}
