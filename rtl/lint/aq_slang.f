// slang lint options, used by scripts/lint.sh
-Wextra
-Werror
--error-limit 50

// A cast to a parameter width is needed at some parameter values and useless
// at others, and slang reports it for every elaborated instance.
-Wno-useless-cast
