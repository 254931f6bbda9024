// bank unit bound checkers
