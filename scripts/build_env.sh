# Compiler cache shared by every build of one build folder
# Sourced by the test and mutant scripts. The cache sits in the build folder
# so that a run with an empty HOME still hits it.
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$(cd "$build" && pwd)/ccache}
  export CCACHE_NOHASHDIR=true
  export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-8G}
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi
