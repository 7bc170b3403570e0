#!/usr/bin/env perl
# usage: faults.pl lines FILE...       eligible lines: file, line, class, operators, text
#        faults.pl apply OPERATOR TEXT  the line with the fault applied
use strict;
use warnings;

my @operators = qw(invert and_or constant index drop_or stuck0 stuck1 swap_compare);
my $control_names = qr/valid|ready|state|head|tail|ptr|pointer|wrap|count|cnt|wait|done|
  reported|pending|free|busy|full|empty|kill|mask|flag/x;
my $operand = qr/[~!]?[A-Za-z_][\w.]*(?:\[[^\]]*\])*/;

# split a statement into the part before the mutable region, the region and the rest
sub parse {
  my ($text) = @_;
  if ($text =~ /^((?:end\s+)?(?:else\s+)?if\s*\()(.*)$/) {
    my ($head, $tail) = ($1, $2);
    my $depth = 1;
    for my $i (0 .. length($tail) - 1) {
      my $c = substr($tail, $i, 1);
      $depth++ if $c eq '(';
      $depth-- if $c eq ')';
      next if $depth;
      my $rest = substr($tail, $i);
      return unless $rest =~ /^\)\s*(?:begin)?$/;
      return ('condition', $head, substr($tail, 0, $i), $rest);
    }
    return;
  }
  if ($text =~ /^((?:assign\s+)?[A-Za-z_]\w*(?:\s*\[[^\]]*\])*\s*<?=\s*)([^;]+)(;)$/) {
    return ('assignment', $1, $2, $3);
  }
  return;
}

# whether a position of the text lies inside square brackets
sub in_brackets {
  my ($text, $position) = @_;
  my $prefix = substr($text, 0, $position);
  return ($prefix =~ tr/[//) > ($prefix =~ tr/]//);
}

sub mutate {
  my ($operator, $kind, $region) = @_;
  my $new = $region;
  if ($operator eq 'invert') {
    return $kind eq 'condition' ? "!($region)" : undef;
  }
  if ($operator eq 'and_or') {
    return $new if $new =~ s/(\s)&&(\s)/$1||$2/ || $new =~ s/(\s)\|\|(\s)/$1&&$2/;
    return $new if $new =~ s/(?<=[\w)\]]) & (?=[\w(~!{])/ | / || $new =~ s/(?<=[\w)\]]) \| (?=[\w(~!{])/ & /;
    return;
  }
  if ($operator eq 'constant') {
    while ($region =~ /(\d+)'([bdh])([0-9a-fA-F_]+)/g) {
      my ($width, $base, $digits, $start) = ($1, $2, $3, $-[0]);
      next if in_brackets($region, $start);
      $digits =~ tr/_//d;
      my $value = $base eq 'b' ? oct("0b$digits") : $base eq 'h' ? hex($digits) : $digits;
      $value = ($value + 1) % (2**$width);
      my $text = $base eq 'b' ? sprintf("%b", $value) : $base eq 'h' ? sprintf("%x", $value) : $value;
      substr($new, $start, length($&)) = "$width'$base$text";
      return $new;
    }
    while ($region =~ /(?<![\w'.])(\d+)(?![\w'{])/g) {
      my $start = $-[0];
      next if in_brackets($region, $start);
      substr($new, $start, length($1)) = $1 + 1;
      return $new;
    }
    return;
  }
  if ($operator eq 'index') {
    return $new if $new =~ s/\[(\d+)\]/'[' . ($1 ^ 1) . ']'/e;
    return $new if $new =~ s/(?<=[\w\]])\[([A-Za-z_]\w*)\]/[0]/;
    return;
  }
  if ($operator eq 'drop_or') {
    return $new if $new =~ s/\s\|\|?\s$operand(?=\s*(?:[;)|]|$))//;
    return;
  }
  if ($operator eq 'stuck0' || $operator eq 'stuck1') {
    return if $kind ne 'assignment' || $region =~ /^\s*(?:\d+'[bdh])?[0-9a-fA-F_]+\s*$/;
    return if $region =~ /^\s*\{\s*\w+\s*\{\s*\d+'[bdh][0-9a-fA-F_]+\s*\}\s*\}\s*$/;
    return $operator eq 'stuck0' ? '0' : '~0';
  }
  if ($operator eq 'swap_compare') {
    return $new if $new =~ s/($operand) (<=|>=|<|>) ($operand)/$3 $2 $1/;
    return;
  }
  die "unknown operator $operator\n";
}

my $mode = shift @ARGV // '';
if ($mode eq 'apply') {
  my ($operator, $text) = @ARGV;
  my ($kind, $head, $region, $rest) = parse($text) or die "cannot parse: $text\n";
  my $new = mutate($operator, $kind, $region);
  die "$operator does not apply to: $text\n" unless defined $new;
  print "$head$new$rest\n";
  exit 0;
}
die "usage: faults.pl lines FILE... | faults.pl apply OPERATOR TEXT\n" unless $mode eq 'lines';

for my $file (@ARGV) {
  open(my $handle, '<', $file) or die "$file: $!\n";
  my ($depth, $in_comment, $always_depth) = (0, 0, -1);
  while (my $line = <$handle>) {
    chomp $line;
    my $code = $line;
    if ($in_comment) {
      next unless $code =~ s{^.*?\*/}{};
      $in_comment = 0;
    }
    $code =~ s{/\*.*?\*/}{}g;
    $in_comment = 1 if $code =~ s{/\*.*$}{};
    $code =~ s{//.*$}{};
    $code =~ s/^\s+|\s+$//g;
    next if $code eq '';

    # always blocks, tracked by begin and end
    my $opens = () = $code =~ /\bbegin\b/g;
    my $closes = () = $code =~ /\bend\b/g;
    $always_depth = $depth if $code =~ /^always\b/;
    my $in_always = $always_depth >= 0;
    $depth += $opens - $closes;
    $always_depth = -1 if $always_depth >= 0 && $depth <= $always_depth && $code !~ /^always\b/;

    next if $line =~ /\t/ || $code ne ($line =~ s/^\s+|\s+$//gr);
    next if $code =~ /^(?:for|while|case|casez|default|function|task|module|input|output|wire|reg|integer|genvar|localparam|parameter|`)\b/;
    my ($kind, $head, $region) = parse($code) or next;
    my @apply = grep { defined mutate($_, $kind, $region) } @operators;
    next unless @apply;
    my ($target) = $head =~ /^(?:assign\s+)?([A-Za-z_]\w*)/;
    my $class = ($kind eq 'condition' || ($in_always && $target =~ $control_names)) ? 'control' : 'data';
    print join("\t", $file, $., $class, join(',', @apply), $code), "\n";
  }
  close $handle;
}
