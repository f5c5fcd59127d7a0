# Compiler cache shared by every build of one build folder
# Sourced by the test and mutant scripts. The cache sits in the build folder
# so that a run with an empty HOME still hits it. Paths are hashed as they
# are, without a base folder, because every compile names its sources by
# their absolute path in the checkout and its generated files relative to
# its object folder. An object therefore hits in the planted-fault copies,
# whose object folders sit deeper than those of the test builds, and the two
# compiles of the profile-fed build see the same file names.
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$(cd "$build" && pwd)/ccache}
  export CCACHE_NOHASHDIR=true
  export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-8G}
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  unset CCACHE_BASEDIR
fi
