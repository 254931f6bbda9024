// pipe unit bound checkers
