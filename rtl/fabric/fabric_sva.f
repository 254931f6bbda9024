// fabric unit bound checkers
